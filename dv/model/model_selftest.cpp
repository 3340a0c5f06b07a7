#include <algorithm>
#include <array>
#include <chrono>
#include <memory>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "fc_model.h"

using namespace fc;

namespace {

int failures = 0;

#define EXPECT_EQ(actual, expected)                                                         \
  do {                                                                                      \
    long long actual_value = static_cast<long long>(actual);                                \
    long long expected_value = static_cast<long long>(expected);                            \
    if (actual_value != expected_value) {                                                   \
      ++failures;                                                                           \
      std::printf("FAIL %s:%d %s = %lld, expected %lld\n", __FILE__, __LINE__, #actual,     \
                  actual_value, expected_value);                                            \
    }                                                                                       \
  } while (0)

#define EXPECT_TRUE(condition)                                                     \
  do {                                                                             \
    if (!(condition)) {                                                            \
      ++failures;                                                                  \
      std::printf("FAIL %s:%d %s\n", __FILE__, __LINE__, #condition);              \
    }                                                                              \
  } while (0)

constexpr uint64_t kNs = 64;
constexpr uint64_t kStart = 0x0123'4560'0000ull;

uint64_t single_beat(uint64_t time, unsigned local, unsigned energy, bool pileup = false) {
  return (uint64_t(pileup) << 61) | (uint64_t(energy & 0xFFF) << 48) |
         (uint64_t(local & 0x7FF) << 37) | (time & ((uint64_t(1) << 37) - 1));
}

uint64_t heartbeat(uint64_t time) { return (uint64_t(1) << 62) | (time & kTimeMask); }

// heartbeats 64 ns apart after from, up to and including to, as a module sends them
void heartbeats(Model& model, int link, uint64_t from, uint64_t to) {
  for (uint64_t time = from + 64 * kNs; time < to; time += 64 * kNs)
    model.beat(link, heartbeat(time));
  model.beat(link, heartbeat(to));
}

unsigned local_index(unsigned ring, unsigned offset) { return (ring << 4) | offset; }

unsigned global_index(unsigned link, unsigned ring, unsigned offset) {
  return link * 1024 + local_index(ring, offset);
}

CalEntry plain_entry() {
  CalEntry entry;
  entry.energy_lower = 0;
  entry.energy_upper = 4095;
  return entry;
}

Bank open_bank(unsigned policy) {
  Bank bank;
  bank.control = 0x300 | policy;
  bank.radial = 256;
  for (int k = 0; k < kSpanEntries; ++k) bank.span[k] = span_entry(true, 0, 0);
  return bank;
}

// one scan on every link, identity tables in both banks
struct Scan {
  Model model;
  std::array<uint64_t, kMaxLinks> last_time{};
  bool started = false;

  explicit Scan(const Bank& bank, uint64_t start = kStart) : model(make_global()) {
    model.set_bank(kActive, bank);
    model.set_bank(kShadow, bank);
    uint64_t word = plain_entry().to_u64();
    for (unsigned crystal = 0; crystal < unsigned(kCrystals); ++crystal) {
      model.set_table(kActive, crystal, word);
      model.set_table(kShadow, crystal, word);
    }
    all_heartbeats(start);
  }

  static Global make_global() {
    Global global;
    global.link_enable = 0xFFFFFFFFu;
    return global;
  }

  void all_heartbeats(uint64_t time) {
    for (int link = 0; link < kMaxLinks; ++link) {
      if (started) keep_alive(unsigned(link), time - 1);
      model.beat(link, heartbeat(time));
      last_time[link] = time & kTimeMask;
    }
    started = true;
  }

  // heartbeats at most 64 ns apart up to a single that would break the heartbeat contract.
  // Times behind the link are left alone, so tests can still send out-of-order beats.
  void keep_alive(unsigned link, uint64_t time) {
    uint64_t step = (time - last_time[link]) & kTimeMask;
    if (step >> 47) return;
    while (step >= 64 * kNs) {
      uint64_t next = (last_time[link] + 64 * kNs) & kTimeMask;
      model.beat(int(link), heartbeat(next));
      last_time[link] = next;
      step -= 64 * kNs;
    }
    if (step >= 32 * kNs) model.beat(int(link), heartbeat(time));
    last_time[link] = time & kTimeMask;
  }

  void single(unsigned link, unsigned ring, unsigned offset, uint64_t time, unsigned energy = 511) {
    keep_alive(link, time);
    model.beat(int(link), single_beat(time, local_index(ring, offset), energy));
  }

  void end(uint64_t time) {
    all_heartbeats(time);
    model.finish();
  }

  uint64_t count(int counter) const { return model.counters().global[counter]; }
};

std::vector<const Event*> accepted(const Model& model, bool delayed) {
  std::vector<const Event*> list;
  for (const Event& event : model.events())
    if (event.reject == Reject::kNone && event.delayed == delayed) list.push_back(&event);
  return list;
}

// window edge

void test_window_edge() {
  Bank bank = open_bank(kTakeAll);
  Scan scan(bank);
  uint64_t t = kStart + 1000 * kNs;

  // exactly W apart: two groups of one
  scan.single(0, 0, 0, t);
  scan.single(16, 0, 0, t + 256);

  // W - 1 apart: one pair
  uint64_t u = t + 100 * kNs;
  scan.single(0, 0, 0, u);
  scan.single(16, 0, 0, u + 255);
  scan.end(t + 10000 * kNs);

  EXPECT_EQ(scan.count(kCntPrompts), 1);
  auto prompts = accepted(scan.model, false);
  EXPECT_EQ(prompts.size(), 1u);
  if (prompts.size() == 1) {
    EXPECT_EQ(prompts[0]->open_time, u);
    EXPECT_EQ(prompts[0]->dt, 255);
  }
  EXPECT_EQ(scan.count(kCntMerged), 4);
  EXPECT_EQ(scan.count(kCntRecords), 1);
  EXPECT_TRUE(scan.model.warnings().clean());
}

// prompt multiples: triple, 9 and 17 singles on distinct modules 8 LSB apart

Scan* prompt_group(unsigned policy, unsigned size) {
  Scan* scan = new Scan(open_bank(policy));
  uint64_t t = kStart + 1000 * kNs;
  for (unsigned i = 0; i < size; ++i) {
    unsigned energy = 400 + ((i * 7) % 11) * 10;
    scan->single(i, 0, 0, t + 8 * i, energy);
  }
  scan->end(t + 10000 * kNs);
  return scan;
}

void test_prompt_multiples() {
  for (unsigned size : {3u, 9u, 17u}) {
    for (unsigned policy : {kTakeAll, kKillAll, kHighestEnergy}) {
      Scan* scan = prompt_group(policy, size);
      auto prompts = accepted(scan->model, false);
      uint64_t expected = 0;
      if (policy == kTakeAll && size <= 16) expected = size * (size - 1) / 2;
      if (policy == kHighestEnergy) expected = 1;
      EXPECT_EQ(prompts.size(), expected);
      EXPECT_EQ(scan->count(kCntPromptOver), (policy == kTakeAll && size > 16) ? 1 : 0);

      // take all: (i, j) in order of i then j
      if (policy == kTakeAll && size <= 16) {
        size_t n = 0;
        bool ordered = true;
        for (unsigned i = 0; i < size; ++i)
          for (unsigned j = i + 1; j < size; ++j, ++n) {
            const Event* event = prompts[n];
            unsigned first = std::min(event->crystal_a, event->crystal_b) / 1024;
            unsigned second = std::max(event->crystal_a, event->crystal_b) / 1024;
            if (first != i || second != j) ordered = false;
          }
        EXPECT_TRUE(ordered);
      }

      // energies 400 + ((7i) mod 11) * 10 are 400 470 430 500 460 420 490 450 410 480 440 400
      // 470 430 500 460 420, so the triple gives (1, 2), nine give (3, 6), and seventeen give
      // (3, 14) because the second 500 beats 490
      if (policy == kHighestEnergy && prompts.size() == 1) {
        unsigned first = std::min(prompts[0]->crystal_a, prompts[0]->crystal_b) / 1024;
        unsigned second = std::max(prompts[0]->crystal_a, prompts[0]->crystal_b) / 1024;
        EXPECT_EQ(first, size == 3 ? 1u : 3u);
        EXPECT_EQ(second, size == 3 ? 2u : size == 9 ? 6u : 14u);
      }
      EXPECT_TRUE(!scan->model.warnings().reorder_overflow_possible);
      delete scan;
    }
  }

  // an 18th single calibrated 200 LSB earlier would precede the opener, which the full
  // buffer has already released
  Scan scan(open_bank(kTakeAll));
  CalEntry early = plain_entry();
  early.time_offset = -200;
  scan.model.set_table(kActive, global_index(20, 0, 0), early.to_u64());
  uint64_t t = kStart + 1000 * kNs;
  for (unsigned i = 0; i < 17; ++i) scan.single(i, 0, 0, t + 8 * i);
  scan.single(20, 0, 0, t + 140);
  scan.end(t + 10000 * kNs);
  EXPECT_TRUE(scan.model.warnings().reorder_overflow_possible);
  EXPECT_TRUE(!scan.model.counters().known[kCntReorderDrop]);
}

// delayed multiples: opener alone at t0, k delayed members at t0 - D + 4i

void test_delayed_multiples() {
  for (unsigned size : {1u, 3u, 9u, 17u}) {
    for (unsigned policy : {kTakeAll, kKillAll, kHighestEnergy}) {
      Bank bank = open_bank(policy);
      bank.delay = 1000;
      Scan scan(bank);
      uint64_t t0 = kStart + 2000 * kNs;
      uint64_t base = t0 - 1000;
      for (unsigned i = 0; i < size; ++i) scan.single(i + 1, 1, 0, base + 4 * i, 300 + (i % 4) * 50);
      scan.single(0, 0, 0, t0, 511);
      scan.end(t0 + 10000 * kNs);

      auto delayeds = accepted(scan.model, true);
      uint64_t expected = 0;
      if (policy == kTakeAll) expected = size <= 16 ? size : 0;
      if (policy == kKillAll) expected = size == 1 ? 1 : 0;
      if (policy == kHighestEnergy) expected = 1;
      EXPECT_EQ(delayeds.size(), expected);
      EXPECT_EQ(scan.count(kCntDelayedOver), (policy == kTakeAll && size > 16) ? 1 : 0);
      for (const Event* event : delayeds) {
        EXPECT_EQ(event->open_time, t0);
        EXPECT_EQ(scan.model.singles()[event->opener].link, 0);
      }

      // highest energy: 300 + (i mod 4) * 50 peaks first at i = 3
      if (policy == kHighestEnergy && size >= 4) {
        unsigned delayed_link = scan.model.singles()[delayeds[0]->single_a].link == 0
                                    ? scan.model.singles()[delayeds[0]->single_b].link
                                    : scan.model.singles()[delayeds[0]->single_a].link;
        EXPECT_EQ(delayed_link, 4);
      }
    }
  }
}

// take all delayed with a prompt pair: prompt member m pairs with d only when t_m < t_d + D

void test_delayed_take_all_members() {
  Bank bank = open_bank(kTakeAll);
  bank.delay = 1000;
  Scan scan(bank);
  uint64_t t0 = kStart + 2000 * kNs;

  // delayed d1 at t0 - D + 10 and d2 at t0 - D + 100, prompt member at t0 + 50
  scan.single(3, 0, 0, t0 - 1000 + 10);
  scan.single(4, 0, 0, t0 - 1000 + 100);
  scan.single(0, 0, 0, t0);
  scan.single(9, 0, 0, t0 + 50);
  scan.end(t0 + 10000 * kNs);

  // (o, d1), (o, d2), (m, d2); m is later than d1 + D
  auto delayeds = accepted(scan.model, true);
  EXPECT_EQ(delayeds.size(), 3u);
  // d1, d2 are themselves a prompt pair, and the opener pair is another
  EXPECT_EQ(scan.count(kCntPrompts), 2);

  // dt = (t_d + D) - t_a: +10 and +100 from the opener; (m, d2) gives 100 - 50 = 50 and is
  // swapped because module 9 lies beyond module 4, so it reads -50 from d2 to m
  if (delayeds.size() == 3) {
    EXPECT_EQ(delayeds[0]->crystal_a, 0u);
    EXPECT_EQ(delayeds[0]->crystal_b, 3u * 1024);
    EXPECT_EQ(delayeds[0]->dt, 10);
    EXPECT_EQ(delayeds[1]->dt, 100);
    EXPECT_EQ(delayeds[2]->crystal_a, 4u * 1024);
    EXPECT_EQ(delayeds[2]->crystal_b, 9u * 1024);
    EXPECT_EQ(delayeds[2]->dt, -50);
  }
}

// lor and tof, worked by hand

void test_lor_examples() {
  Bank bank = open_bank(kTakeAll);
  bank.radial = 128;
  bank.span[33] = span_entry(true, 3, -5);
  bank.tof_half = 640;
  bank.tof_recip = 512;
  bank.tof_bins = 11;
  bank.hist_prompt_base = 0x12'3400'0001ull;
  bank.stride_plane = 100000;
  bank.stride_view = 300;
  bank.stride_radial = 11;
  bank.control = 0x700;
  Scan scan(bank);
  uint64_t t = kStart + 1000 * kNs;

  // A link 20 ring 10 offset 5: ta = 325, ra = 10, crystal 20645
  // B link 3 ring 40 offset 2: tb = 50, rb = 40, crystal 3714
  // dt = +100. ta > tb swaps: A = 3714, B = 20645, dt = -100
  // sum 375, diff 275, view 187, radial 275 + 128 - 256 = 147
  // k = 10 - 40 + 63 = 33, plane = -5 + 40 + 10 = 45, segment 3
  // x = -100 + 640 = 540, (540 * 512) >> 16 = 4
  // index 45 * 100000 + 187 * 300 + 147 * 11 + 4 = 4557721, byte address 0x1234000000 + 9115442
  scan.single(20, 10, 5, t);
  scan.single(3, 40, 2, t + 100);

  // second pair with sum >= 512 and RADIAL 128: A link 20 offset 0 ring 5 (320), B link 25
  // offset 8 ring 9 (408); sum 728 becomes 216, diff 512 - 88 = 424, swap, radial 296 >= 256
  scan.single(20, 5, 0, t + 200 * kNs);
  scan.single(25, 9, 8, t + 200 * kNs + 60);
  scan.end(t + 10000 * kNs);

  EXPECT_EQ(scan.count(kCntPrompts), 1);
  EXPECT_EQ(scan.count(kCntRadialReject), 1);
  auto prompts = accepted(scan.model, false);
  EXPECT_EQ(prompts.size(), 1u);
  if (prompts.size() == 1) {
    const Event& event = *prompts[0];
    EXPECT_EQ(event.crystal_a, 3714u);
    EXPECT_EQ(event.crystal_b, 20645u);
    EXPECT_EQ(event.dt, -100);
    EXPECT_EQ(event.view, 187u);
    EXPECT_EQ(event.radial, 147u);
    EXPECT_EQ(event.plane, 45u);
    EXPECT_EQ(event.segment, 3u);
    EXPECT_EQ(event.tof, 4u);
    EXPECT_EQ(event.hist_addr, 0x12'3400'0000ull + 9115442);
    EXPECT_EQ(scan.model.hist().size(), 1u);
    EXPECT_EQ(scan.model.hist().begin()->second, 1);
    EXPECT_EQ(scan.count(kCntHistIncr), 1);
    uint64_t word = scan.model.records()[0].word;
    DecodedRecord record = decode_record(word);
    EXPECT_EQ(record.kind, kRecPrompt);
    EXPECT_EQ(record.crystal_a, 3714u);
    EXPECT_EQ(record.crystal_b, 20645u);
    EXPECT_EQ(record.tof, 4u);
    EXPECT_EQ(record.time_ns, uint32_t((t >> 6) & 0x3FFFFFF));
  }

  // the same second pair with RADIAL 256: radial 424, view 108, A = link 25 (ring 9),
  // B = link 20 (ring 5), dt = -60, k = 5 - 9 + 63 = 59, plane 14 with a zero base,
  // x = 580, (580 * 512) >> 16 = 4
  Bank wide = bank;
  wide.radial = 256;
  wide.span[59] = span_entry(true, 7, 0);
  Scan second(wide);
  second.single(20, 5, 0, t);
  second.single(25, 9, 8, t + 60);
  second.end(t + 10000 * kNs);
  auto wide_prompts = accepted(second.model, false);
  EXPECT_EQ(wide_prompts.size(), 1u);
  if (wide_prompts.size() == 1) {
    const Event& event = *wide_prompts[0];
    EXPECT_EQ(event.crystal_a, global_index(25, 9, 8));
    EXPECT_EQ(event.crystal_b, global_index(20, 5, 0));
    EXPECT_EQ(event.dt, -60);
    EXPECT_EQ(event.view, 108u);
    EXPECT_EQ(event.radial, 424u);
    EXPECT_EQ(event.plane, 14u);
    EXPECT_EQ(event.segment, 7u);
    EXPECT_EQ(event.tof, 4u);
  }

  // the fov table of the lower module decides, and an invalid span entry drops the pair
  Bank closed = bank;
  closed.fov[3] &= ~(uint32_t(1) << 20);
  closed.span[33] = span_entry(false, 0, 0);
  Scan third(closed);
  third.single(20, 10, 5, t);
  third.single(3, 40, 2, t + 100);
  third.single(20, 10, 5, t + 50 * kNs);
  third.single(4, 40, 2, t + 50 * kNs + 100);
  third.end(t + 10000 * kNs);
  EXPECT_EQ(third.count(kCntFovReject), 1);
  EXPECT_EQ(third.count(kCntSpanReject), 1);
  EXPECT_EQ(third.count(kCntPrompts), 0);
}

// time extension across the 37-bit and 48-bit wraps, out-of-order and unreferenced singles

void test_time_extension() {
  Bank bank = open_bank(kTakeAll);
  uint64_t start = (uint64_t(5) << 37) + (uint64_t(1) << 37) - 100;
  Scan scan(bank, start);

  // low 50 after P low 2^37 - 100: d = 150, the upper bits step to 6
  scan.single(0, 0, 0, 50);
  // link 1 low 2^37 - 200 is 100 behind its P: out of order, P unchanged
  scan.model.beat(1, single_beat((uint64_t(1) << 37) - 200, 0, 511));
  // a heartbeat behind P is out of order too
  scan.model.beat(0, heartbeat(start + 10));
  scan.single(16, 0, 0, 100);
  scan.end(start + 10000 * kNs);

  const auto& singles = scan.model.singles();
  EXPECT_EQ(singles.size(), 3u);
  EXPECT_EQ(singles[0].raw_time, (uint64_t(6) << 37) + 50);
  EXPECT_TRUE(singles[1].fate == Fate::kOutOfOrder);
  EXPECT_EQ(singles[2].raw_time, (uint64_t(6) << 37) + 100);
  EXPECT_EQ(scan.count(kCntOutOfOrder), 2);
  EXPECT_EQ(scan.model.counters().link_loss[1], 1);
  EXPECT_EQ(scan.model.counters().link_loss[0], 1);
  EXPECT_EQ(scan.model.counters().link_singles[0], 1);
  EXPECT_EQ(scan.count(kCntPrompts), 1);

  // a pair across the 48-bit wrap keeps its order
  uint64_t edge = kTimeMask - 20;
  Scan wrap(bank, edge - 1000);
  wrap.single(0, 0, 0, edge);
  wrap.single(16, 0, 0, edge + 40);
  wrap.end(edge + 10000 * kNs);
  auto prompts = accepted(wrap.model, false);
  EXPECT_EQ(prompts.size(), 1u);
  if (prompts.size() == 1) {
    EXPECT_EQ(prompts[0]->dt, 40);
    EXPECT_EQ(prompts[0]->open_time, edge);
  }
  EXPECT_EQ(wrap.model.singles()[1].raw_time, 19u);

  // singles before the first heartbeat and with bit 10 of the local index set
  Global global;
  global.link_enable = 0x3;
  Model model(global);
  model.beat(0, single_beat(10, 0, 511));
  model.beat(0, heartbeat(1000));
  model.beat(0, single_beat(1010, 0x400, 511));
  model.beat(0, uint64_t(2) << 62);
  model.beat(2, single_beat(1010, 0, 511));
  model.finish();
  EXPECT_EQ(model.counters().global[kCntNoReference], 1);
  EXPECT_EQ(model.counters().global[kCntBadCrystal], 1);
  EXPECT_EQ(model.counters().global[kCntFormat], 1);
  EXPECT_EQ(model.counters().global[kCntLinkDisabled], 1);
  EXPECT_EQ(model.counters().link_loss[0], 3);
}

// a single more than 2^14 - 1 LSB ahead of its link is out of order and leaves P alone

void test_forward_jump() {
  Bank bank = open_bank(kTakeAll);
  {
    Scan scan(bank);

    // d = 16383 passes, d = 16384 from the new P does not
    scan.model.beat(0, single_beat(kStart + 16383, local_index(0, 0), 511));
    uint64_t m_before = scan.model.m_time();
    scan.model.beat(0, single_beat(kStart + 16383 + 16384, local_index(0, 1), 511));
    EXPECT_EQ(scan.model.m_time(), m_before);
    scan.model.beat(0, single_beat(kStart + 16383 + 1000, local_index(0, 2), 511));

    // a jump just short of 2^36, and one with bit 10 set, which rule 4 decides first
    scan.model.beat(1, single_beat(kStart + (uint64_t(1) << 36) - 1, 0, 511));
    scan.model.beat(2, single_beat(kStart + 20000, 0x400, 511));

    // a heartbeat 2^14 ahead is a forward jump too, and the next single extends from the old P
    scan.model.beat(3, heartbeat(kStart + 16383));
    scan.model.beat(3, heartbeat(kStart + 16383 + 16384));
    EXPECT_EQ(scan.model.m_time(), kStart + 17383);
    scan.model.beat(3, single_beat(kStart + 16383 + 10, 0, 511));
    scan.last_time[0] = kStart + 17383;
    scan.last_time[3] = kStart + 16393;
    scan.end(kStart + 20000 * kNs);

    const auto& singles = scan.model.singles();
    EXPECT_EQ(singles.size(), 6u);
    if (singles.size() == 6) {
      EXPECT_TRUE(singles[0].fate == Fate::kKept);
      EXPECT_EQ(singles[0].raw_time, kStart + 16383);
      EXPECT_TRUE(singles[1].fate == Fate::kForwardJump);
      EXPECT_TRUE(singles[2].fate == Fate::kKept);
      EXPECT_EQ(singles[2].raw_time, kStart + 17383);
      EXPECT_TRUE(singles[3].fate == Fate::kForwardJump);
      EXPECT_TRUE(singles[4].fate == Fate::kForwardJump);
      EXPECT_TRUE(singles[5].fate == Fate::kKept);
      EXPECT_EQ(singles[5].raw_time, kStart + 16393);
    }
    EXPECT_EQ(scan.count(kCntOutOfOrder), 4);
    EXPECT_EQ(scan.count(kCntBadCrystal), 0);
    EXPECT_EQ(scan.count(kCntMerged), 3);
    EXPECT_EQ(scan.model.counters().link_loss[0], 1);
    EXPECT_EQ(scan.model.counters().link_singles[0], 2);
    EXPECT_EQ(scan.model.counters().link_loss[1], 1);
    EXPECT_EQ(scan.model.counters().link_loss[2], 1);
    EXPECT_EQ(scan.model.counters().link_loss[3], 1);
    EXPECT_EQ(scan.model.irq_raw() & 0x80u, 0x80u);
  }

  // the 16th forward jump since P was set clears the reference. The next heartbeat not before P
  // is taken if it is less than 2^40 ahead, and one 2^40 ahead stays a forward jump.
  {
    Scan scan(bank);
    uint64_t ahead = kStart + 1000000 * kNs;
    for (int i = 0; i < 15; ++i) scan.model.beat(0, heartbeat(ahead + uint64_t(i)));
    EXPECT_TRUE(scan.model.link_reference(0));
    scan.model.beat(0, single_beat(kStart + 100, 0, 511));
    for (int i = 0; i < 15; ++i) scan.model.beat(0, single_beat(ahead + uint64_t(i), 0, 511));
    EXPECT_TRUE(scan.model.link_reference(0));
    scan.model.beat(0, heartbeat(ahead + 20));
    EXPECT_TRUE(!scan.model.link_reference(0));
    scan.model.beat(0, single_beat(ahead + 30, 0, 511));
    scan.model.beat(0, heartbeat(kStart + 50));
    scan.model.beat(0, heartbeat(kStart + 100 + (uint64_t(1) << 40)));
    EXPECT_TRUE(!scan.model.link_reference(0));
    EXPECT_EQ(scan.model.m_time(), kStart + 100);
    scan.model.beat(0, heartbeat(ahead + 40));
    EXPECT_TRUE(scan.model.link_reference(0));
    EXPECT_EQ(scan.model.m_time(), ahead + 40);
    scan.model.beat(0, single_beat(ahead + 50, 0, 511));

    // link 1, 1 ms behind the new M, is now late
    scan.model.beat(1, single_beat(kStart + 200, 0, 511));
    const auto& singles = scan.model.singles();
    EXPECT_EQ(singles.size(), 19u);
    if (singles.size() == 19) {
      EXPECT_TRUE(singles[0].fate == Fate::kKept);
      for (int i = 1; i < 16; ++i) EXPECT_TRUE(singles[i].fate == Fate::kForwardJump);
      EXPECT_TRUE(singles[16].fate == Fate::kNoReference);
      EXPECT_TRUE(singles[17].fate == Fate::kKept);
      EXPECT_EQ(singles[17].raw_time, ahead + 50);
      EXPECT_TRUE(singles[18].fate == Fate::kLate);
      EXPECT_TRUE(singles[18].skew_valid);
      EXPECT_EQ(singles[18].skew, int64_t(ahead + 50 - kStart - 200));
    }
    EXPECT_EQ(scan.count(kCntOutOfOrder), 15 + 15 + 1 + 1 + 1);
    EXPECT_EQ(scan.count(kCntNoReference), 1);
    EXPECT_EQ(scan.count(kCntLate), 1);
  }

  // across the 37-bit wrap: P low is 2^37 - 50, so low 16334 is d = 16384 and low 16333 is 16383
  {
    uint64_t start = (uint64_t(3) << 37) - 50;
    Scan scan(bank, start);
    scan.model.beat(0, single_beat(16334, 0, 511));
    scan.model.beat(0, single_beat(16333, 0, 511));
    scan.last_time[0] = (uint64_t(3) << 37) + 16333;
    scan.end(start + 20000 * kNs);
    const auto& singles = scan.model.singles();
    EXPECT_EQ(singles.size(), 2u);
    if (singles.size() == 2) {
      EXPECT_TRUE(singles[0].fate == Fate::kForwardJump);
      EXPECT_TRUE(singles[1].fate == Fate::kKept);
      EXPECT_EQ(singles[1].raw_time, (uint64_t(3) << 37) + 16333);
    }
    EXPECT_EQ(scan.count(kCntOutOfOrder), 1);
  }
}

// late singles against M - S

void test_late() {
  Bank bank = open_bank(kTakeAll);
  Scan scan(bank);
  uint64_t skew = 128000;

  // link 1 runs 5 us ahead; link 0 sends 1.5 us behind and 0.5 us ahead of M - S
  heartbeats(scan.model, 1, kStart, kStart + 5000 * kNs);
  scan.single(0, 0, 0, kStart + 5000 * kNs - skew - 1500 * kNs);
  scan.single(0, 0, 0, kStart + 5000 * kNs - skew + 500 * kNs);
  scan.end(kStart + 20000 * kNs);

  const auto& singles = scan.model.singles();
  EXPECT_TRUE(singles[0].fate == Fate::kLate);
  EXPECT_EQ(singles[0].late_margin, -int64_t(1500 * kNs));
  EXPECT_TRUE(singles[1].fate == Fate::kKept);
  EXPECT_EQ(singles[1].late_margin, int64_t(500 * kNs));
  EXPECT_TRUE(!singles[1].late_ambiguous);
  EXPECT_EQ(scan.count(kCntLate), 1);
  EXPECT_EQ(scan.model.counters().link_loss[0], 1);

  // within 200 ns of the boundary is flagged
  Scan band(bank);
  heartbeats(band.model, 1, kStart, kStart + 5000 * kNs);
  band.single(0, 0, 0, kStart + 5000 * kNs - skew - 100 * kNs);
  band.end(kStart + 20000 * kNs);
  EXPECT_TRUE(band.model.singles()[0].late_ambiguous);
  EXPECT_EQ(band.model.warnings().late_ambiguous, 1u);
}

// epoch switch with T between the two singles of a pair

void test_epoch_switch() {
  Bank old_bank = open_bank(kTakeAll);
  old_bank.window = 256;
  Bank new_bank = open_bank(kTakeAll);
  new_bank.window = 128;
  new_bank.control |= 0x10;
  uint64_t t_switch = kStart + 5000 * kNs;

  // opener old at T - 100, partner new at T + 50: dt 150 < old W, an old-epoch pair
  {
    Scan scan(old_bank);
    scan.model.set_bank(kShadow, new_bank);
    scan.model.arm_switch(t_switch, false, true, false, 7);
    scan.single(0, 0, 0, t_switch - 2000);
    scan.single(16, 0, 0, t_switch - 1800);
    scan.single(0, 0, 0, t_switch - 100);
    scan.single(16, 0, 0, t_switch + 50);
    scan.single(0, 0, 0, t_switch + 1000);
    scan.single(16, 0, 0, t_switch + 1100);
    scan.single(0, 0, 0, t_switch + 2000);
    scan.single(16, 0, 0, t_switch + 2200);
    scan.end(t_switch + 10000 * kNs);

    const auto& singles = scan.model.singles();
    EXPECT_EQ(singles[2].epoch, 0u);
    EXPECT_EQ(singles[3].epoch, 1u);
    EXPECT_TRUE(!scan.model.switches()[0].late);
    EXPECT_TRUE(scan.model.switches()[0].fired);

    // old pair, old pair across T, new pair at 100 < 128, nothing at 200 >= 128
    const auto& records = scan.model.records();
    EXPECT_EQ(records.size(), 4u);
    if (records.size() == 4) {
      EXPECT_EQ(records[0].kind, kRecPrompt);
      EXPECT_EQ(records[1].kind, kRecPrompt);
      EXPECT_EQ(records[2].kind, kRecFrame);
      EXPECT_EQ(records[3].kind, kRecPrompt);
      EXPECT_EQ(scan.model.events()[size_t(records[1].event)].epoch, 0u);
      EXPECT_EQ(records[2].word, encode_marker(kRecFrame, false, 7, t_switch));
      EXPECT_EQ(scan.model.events()[size_t(records[3].event)].epoch, 1u);
    }
  }

  // with a table swap the new partner moves 200 LSB earlier and opens the group itself,
  // so the pair takes the new epoch and its W of 128 (gap 100)
  {
    Scan scan(old_bank);
    CalEntry early = plain_entry();
    early.time_offset = -200;
    scan.model.set_table(kShadow, global_index(16, 0, 0), early.to_u64());
    scan.model.set_bank(kShadow, new_bank);
    scan.model.arm_switch(t_switch, true, true, true, 9);
    scan.single(0, 0, 0, t_switch - 100);
    scan.single(16, 0, 0, t_switch + 0);
    scan.end(t_switch + 10000 * kNs);

    const auto& singles = scan.model.singles();
    EXPECT_EQ(singles[1].epoch, 1u);
    EXPECT_EQ(singles[1].cal_time, t_switch - 200);
    const auto& records = scan.model.records();
    EXPECT_EQ(records.size(), 3u);
    if (records.size() == 3) {
      EXPECT_EQ(records[0].kind, kRecFrame);
      EXPECT_EQ(records[1].kind, kRecGate);
      EXPECT_EQ(records[2].kind, kRecPrompt);
      const Event& event = scan.model.events()[size_t(records[2].event)];
      EXPECT_EQ(event.epoch, 1u);
      EXPECT_EQ(event.open_time, t_switch - 200);
    }
    EXPECT_EQ(scan.model.active_table_bank(), 1);
  }

  // a switch armed after the merge passed T is late
  {
    Scan scan(old_bank);
    scan.all_heartbeats(t_switch + 4000 * kNs);
    scan.model.arm_switch(t_switch, false, true, false, 1);
    scan.end(t_switch + 10000 * kNs);
    EXPECT_TRUE(scan.model.switches()[0].late);
    EXPECT_EQ(decode_record(scan.model.records()[0].word).late, true);
  }
}

// histogram saturation

void test_saturation() {
  Bank bank = open_bank(kTakeAll);
  bank.control = 0x400;
  Scan scan(bank);
  uint64_t t = kStart + 1000 * kNs;
  scan.model.set_hist_initial(2 * (128 * 0 + 0), 65534);
  for (int i = 0; i < 3; ++i) {
    scan.single(0, 0, 0, t + i * 200 * kNs);
    scan.single(16, 0, 0, t + i * 200 * kNs + 10);
  }
  scan.end(t + 10000 * kNs);
  EXPECT_EQ(scan.count(kCntHistIncr), 3);
  EXPECT_EQ(scan.count(kCntHistSat), 2);
  EXPECT_EQ(scan.model.hist().at(0), 65535);
  EXPECT_TRUE(compare_hist(scan.model.hist(), [](uint64_t) { return uint16_t(65535); }).empty());
  EXPECT_TRUE(!compare_hist(scan.model.hist(), [](uint64_t) { return uint16_t(3); }).empty());
}

// comparison freedom

void test_compare() {
  std::vector<Record> expected;
  auto add = [&](RecordKind kind, unsigned a) {
    Record record;
    record.kind = kind;
    record.word = kind >= kRecFrame ? encode_marker(kind, false, a, 1000)
                                    : encode_event(kind, 0, a, a + 1, 64 * a);
    expected.push_back(record);
  };
  add(kRecPrompt, 1);
  add(kRecDelayed, 2);
  add(kRecPrompt, 3);
  add(kRecFrame, 4);
  add(kRecPrompt, 5);
  add(kRecDelayed, 6);

  std::vector<uint64_t> words;
  for (const Record& record : expected) words.push_back(record.word);
  EXPECT_TRUE(compare_records(expected, words).empty());

  // prompt and delayed may interleave freely, and the lap bit is ignored
  std::vector<uint64_t> moved = {words[0], words[2], words[1] | (uint64_t(1) << 61), words[3],
                                 words[5], words[4]};
  EXPECT_TRUE(compare_records(expected, moved).empty());

  // prompts out of order, or an event across the marker, are caught
  std::vector<uint64_t> swapped = {words[2], words[1], words[0], words[3], words[4], words[5]};
  EXPECT_TRUE(!compare_records(expected, swapped).empty());
  std::vector<uint64_t> crossed = {words[0], words[1], words[3], words[2], words[4], words[5]};
  EXPECT_TRUE(!compare_records(expected, crossed).empty());
  std::vector<uint64_t> missing = {words[0], words[1], words[2], words[3], words[4]};
  EXPECT_TRUE(!compare_records(expected, missing).empty());
}

// calibration entry round trip and energy arithmetic

void test_calibration() {
  CalEntry entry;
  entry.time_offset = -256;
  entry.gain = 0x3FFF;
  entry.energy_offset = -512;
  entry.energy_lower = 0x123;
  entry.energy_upper = 0xABC;
  entry.dead = true;
  uint64_t word = entry.to_u64();
  CalEntry back = CalEntry::from_u64(word);
  EXPECT_EQ(back.time_offset, -256);
  EXPECT_EQ(back.gain, 0x3FFFu);
  EXPECT_EQ(back.energy_offset, -512);
  EXPECT_EQ(back.energy_lower, 0x123u);
  EXPECT_EQ(back.energy_upper, 0xABCu);
  EXPECT_TRUE(back.dead);
  EXPECT_EQ(back.to_u64(), word);

  // E = ((1000 * 6144) >> 12) + 20 = 1520, window 400 to 1500 drops it
  Bank bank = open_bank(kTakeAll);
  Scan scan(bank);
  CalEntry hot = plain_entry();
  hot.gain = 6144;
  hot.energy_offset = 20;
  hot.energy_lower = 400;
  hot.energy_upper = 1500;
  scan.model.set_table(kActive, global_index(0, 0, 1), hot.to_u64());
  hot.energy_upper = 1520;
  scan.model.set_table(kActive, global_index(0, 0, 2), hot.to_u64());
  uint64_t t = kStart + 1000 * kNs;
  scan.single(0, 0, 1, t, 1000);
  scan.single(0, 0, 2, t + 100 * kNs, 1000);
  scan.end(t + 10000 * kNs);
  EXPECT_EQ(scan.model.singles()[0].cal_energy, 1520u);
  EXPECT_TRUE(scan.model.singles()[0].fate == Fate::kEnergyWindow);
  EXPECT_TRUE(scan.model.singles()[1].fate == Fate::kKept);
  EXPECT_EQ(scan.count(kCntEnergyWindow), 1);
}

// delayed history loss, counted once per window when its start lies more than 448 singles before
// the last member of its prompt group. Every window starts at the first single, so filler i sits
// i + 1 singles after the start of its own empty window and the opener fillers + 1 after its member.

void test_history() {
  for (unsigned fillers : {400u, 447u, 448u, 450u, 600u}) {
    Bank bank = open_bank(kTakeAll);
    bank.window = 64;
    bank.delay = 64000;
    Scan scan(bank);
    uint64_t t0 = kStart + 3000 * kNs;

    scan.single(1, 0, 0, t0 - 64000);
    for (unsigned i = 0; i < fillers; ++i) scan.single(2 + i % 8, 0, i % 16, t0 - 64000 + 100 * (i + 1));
    scan.single(0, 0, 0, t0);
    scan.end(t0 + 20000 * kNs);

    unsigned lost_fillers = fillers > 448 ? fillers - 448 : 0;
    bool opener_lost = fillers + 1 > 448;
    EXPECT_EQ(scan.count(kCntHistoryLost), lost_fillers + (opener_lost ? 1 : 0));
    EXPECT_EQ(scan.count(kCntDelayeds), opener_lost ? 0 : 1);
    EXPECT_EQ(scan.count(kCntPrompts), 0);
    EXPECT_TRUE(scan.model.warnings().clean());
  }
}

// one window far from its start among windows that start close by. A burst of singles inside
// one prompt window is one group, whose last member lies far from the start of its own window.

struct BurstScan {
  std::unique_ptr<Scan> scan;
  uint64_t t0 = kStart + 3000 * kNs;
  static constexpr uint64_t kDelay = 64000;

  BurstScan(unsigned policy, unsigned members, unsigned burst, bool empty_window) {
    Bank bank = open_bank(policy);
    bank.window = 512;
    bank.delay = kDelay;
    scan = std::make_unique<Scan>(bank);
    uint64_t start = t0 - kDelay;

    // delayed members 8 LSB apart, or one single just past the window end
    if (empty_window)
      scan->single(0, 1, 0, start + 612);
    else
      for (unsigned i = 0; i < members; ++i) scan->single(i, 1, 0, start + 10 + 8 * i);

    // burst 1000 LSB after the window, eight singles per LSB on links 17 to 24
    for (unsigned i = 0; i < burst; ++i)
      scan->single(17 + i % 8, 2, i % 16, start + 1000 + i / 8, 400 + i % 7);

    scan->single(30, 0, 0, t0);
    scan->end(t0 + 20000 * kNs);
  }

  uint64_t count(int counter) const { return scan->count(counter); }
  const Warnings& warnings() const { return scan->model.warnings(); }
};

void test_history_start() {
  // one member at position 0, the burst at 1 to burst and the opener after it. The burst
  // group's own empty window starts at position 0 too, and a take-all burst is discarded.
  for (unsigned policy : {kTakeAll, kKillAll, kHighestEnergy}) {
    for (unsigned burst : {400u, 447u, 448u, 450u, 512u, 600u}) {
      BurstScan run(policy, 1, burst, false);
      bool opener_lost = burst + 1 > 448;
      bool burst_lost = policy != kTakeAll && burst > 448;
      EXPECT_EQ(run.count(kCntHistoryLost), (opener_lost ? 1 : 0) + (burst_lost ? 1 : 0));
      EXPECT_EQ(run.count(kCntDelayeds), opener_lost ? 0 : 1);
      EXPECT_EQ(run.count(kCntDelayedOver), 0);
      EXPECT_TRUE(run.warnings().clean());

      // the burst is one prompt group: take all discards it, highest energy keeps one pair
      EXPECT_EQ(run.count(kCntPromptOver), policy == kTakeAll ? 1 : 0);
      EXPECT_EQ(run.count(kCntPrompts), policy == kHighestEnergy ? 1 : 0);
      EXPECT_TRUE(!run.warnings().reorder_overflow_possible);
    }
  }

  // an empty window starts at the first single at or after t0 - D
  for (unsigned burst : {400u, 500u, 600u}) {
    BurstScan run(kKillAll, 0, burst, true);
    EXPECT_EQ(run.count(kCntHistoryLost), (burst + 1 > 448 ? 1 : 0) + (burst > 448 ? 1 : 0));
    EXPECT_EQ(run.count(kCntDelayeds), 0);
  }

  // a lost window of 17 members is counted as lost, never as a take-all overflow. The 17
  // members are a prompt group over 16 too, whose own window goes with it.
  {
    BurstScan run(kTakeAll, 17, 600, false);
    EXPECT_EQ(run.count(kCntHistoryLost), 1);
    EXPECT_EQ(run.count(kCntDelayedOver), 0);
    EXPECT_EQ(run.count(kCntPromptOver), 2);
    EXPECT_EQ(run.count(kCntDelayeds), 0);
    EXPECT_TRUE(run.warnings().clean());
  }
  {
    BurstScan run(kTakeAll, 17, 0, false);
    EXPECT_EQ(run.count(kCntHistoryLost), 0);
    EXPECT_EQ(run.count(kCntDelayedOver), 1);
    EXPECT_EQ(run.count(kCntPromptOver), 1);
    EXPECT_TRUE(run.warnings().clean());
  }

  // kill all and highest energy keep no size limit, so 17 members lost count the same. The
  // burst group of 600 loses its own window as well.
  for (unsigned policy : {kKillAll, kHighestEnergy}) {
    BurstScan run(policy, 17, 600, false);
    EXPECT_EQ(run.count(kCntHistoryLost), 2);
    EXPECT_EQ(run.count(kCntDelayeds), 0);
    BurstScan kept(policy, 17, 300, false);
    EXPECT_EQ(kept.count(kCntHistoryLost), 0);
    EXPECT_EQ(kept.count(kCntDelayeds), policy == kHighestEnergy ? 1 : 0);
  }

  // a prompt pair whose opener lies 448 singles after the start and whose second member lies
  // 449 after it is lost, because the distance counts to the last member
  for (unsigned fillers : {446u, 447u}) {
    Bank bank = open_bank(kTakeAll);
    bank.window = 64;
    bank.delay = 64000;
    Scan scan(bank);
    uint64_t t0 = kStart + 3000 * kNs;
    scan.single(1, 0, 0, t0 - 64000);
    for (unsigned i = 0; i < fillers; ++i) scan.single(2 + i % 8, 0, i % 16, t0 - 64000 + 100 * (i + 1));
    scan.single(0, 0, 0, t0);
    scan.single(16, 0, 0, t0 + 20);
    scan.end(t0 + 20000 * kNs);
    bool pair_lost = fillers + 2 > 448;
    EXPECT_EQ(scan.count(kCntHistoryLost), (fillers > 448 ? fillers - 448 : 0) + (pair_lost ? 1 : 0));
    EXPECT_EQ(scan.count(kCntPrompts), 1);
    EXPECT_EQ(scan.count(kCntDelayeds), pair_lost ? 0 : 1);
  }
}

// reference loss, link enable, build options, reset

// link rules at port cycles: the start delay, Lag, backlogs, stall cycles and SKEW writes

struct PortRun {
  Model model;
  uint64_t cycle = 1000;

  PortRun() : model(Global()) {
    model.set_bank(kActive, open_bank(kTakeAll));
    for (unsigned crystal = 0; crystal < 2048; ++crystal)
      model.set_table(kActive, crystal, plain_entry().to_u64());
  }

  // one cycle, then the beats accepted in it
  void tick(uint32_t tvalid = 0, uint32_t tready = ~0u,
            const std::vector<std::pair<int, uint64_t>>& beats = {}) {
    model.cycle(cycle++, tvalid, tready);
    for (const auto& [link, data] : beats) model.beat(link, data);
  }
};

void test_port_timing() {
  PortRun run;
  Model& model = run.model;
  const uint64_t t0 = kStart;
  const int64_t skew = 128000;

  // enabled by a write in cycle w, the links run from w + 193
  run.tick();
  uint64_t write = run.cycle - 1;
  model.set_link_enable(0x3);
  run.tick(0x1, ~0u, {{0, heartbeat(t0)}});
  while (run.cycle < write + kStartCycles) run.tick();
  EXPECT_TRUE(!model.link_running(0));
  run.tick(0x3, ~0u, {{0, heartbeat(t0)}, {1, heartbeat(t0)}});
  EXPECT_TRUE(model.link_running(0));
  EXPECT_EQ(model.lag(), 11u);
  EXPECT_EQ(model.counters().global[kCntLinkDisabled], 1);

  // link 1 steps S + 35840 ahead, link 0 follows to 2000 less than S behind it
  for (uint64_t k = 1; k <= 40; ++k) {
    std::vector<std::pair<int, uint64_t>> beats = {{1, heartbeat(t0 + 4096 * k)}};
    uint32_t tvalid = 0x2;
    if (k <= 9) {
      beats.insert(beats.begin(), {0, heartbeat(t0 + std::min<uint64_t>(4096 * k, 33840))});
      tvalid |= 0x1;
    }
    run.tick(tvalid, ~0u, beats);
  }
  uint64_t last = run.cycle - 1;
  EXPECT_EQ(model.m_time(), t0 + 163840);

  // a single at M - S - 1 is kept Lag - 1 cycles after M moved and late Lag cycles after
  uint64_t edge = t0 + 163840 - skew - 1;
  while (run.cycle < last + 11 - 1) run.tick();
  run.tick(0x1, ~0u, {{0, single_beat(edge, 1, 511)}});
  run.tick(0x1, ~0u, {{0, single_beat(edge, 2, 511)}});
  EXPECT_EQ(model.floor_time(0), edge + 1);

  // a backlog holds the floor while M moves on, through a bubble of one cycle, and ends after
  // 16 cycles with tvalid low
  run.tick(0x1, 0x2);
  EXPECT_TRUE(model.link_backlogged(0));
  for (uint64_t k = 41; k <= 60; ++k) run.tick(0x3, 0x2, {{1, heartbeat(t0 + 4096 * k)}});
  run.tick(0x1, ~0u, {{0, single_beat(edge + 2, 3, 511)}});
  run.tick(0x0);
  run.tick(0x1, ~0u, {{0, single_beat(edge + 3, 3, 511)}});
  EXPECT_TRUE(model.link_backlogged(0));
  EXPECT_EQ(model.floor_time(0), edge + 1);
  for (int i = 0; i < 16; ++i) run.tick(0x0);
  EXPECT_TRUE(model.link_backlogged(0));
  EXPECT_EQ(model.floor_time(0), edge + 1);
  run.tick(0x0);
  EXPECT_TRUE(!model.link_backlogged(0));
  EXPECT_EQ(model.floor_time(0), t0 + 4096 * 60 - skew);
  run.tick(0x1, ~0u, {{0, single_beat(edge + 61, 4, 511)}});

  // stall cycles advance M by 150 each, and only while nothing is accepted. The cycle that
  // began the backlog above was one too.
  uint64_t m = model.m_time();
  run.tick(0x1, 0x2);
  run.tick(0x1, 0x2);
  run.tick(0x3, 0x2, {{1, heartbeat(t0 + 4096 * 60 + 10)}});
  run.tick(0x1, 0x2);
  EXPECT_EQ(model.m_time(), m + 3 * 150);
  EXPECT_EQ(model.stall_cycles(), 4u);

  // SKEW written in cycle w takes effect from w + 1
  while (run.cycle < last + 200) run.tick();
  m = model.m_time();
  model.set_skew(64000);
  EXPECT_EQ(model.floor_time(1), m - skew);
  run.tick();
  EXPECT_EQ(model.floor_time(1), m - 64000);

  // link 1 disabled in cycle d and enabled again soon after runs from d + 194, and a link
  // enabled for the first time 65 cycles after the write
  uint64_t stop = run.cycle - 1;
  model.set_link_enable(0x1);
  run.tick();
  model.set_link_enable(0x7);
  uint64_t enable = run.cycle - 1;
  while (run.cycle < enable + kStartCycles) run.tick();
  EXPECT_TRUE(!model.link_running(2));
  run.tick();
  EXPECT_TRUE(model.link_running(2));
  while (run.cycle < stop + kRestartCycles) run.tick();
  EXPECT_TRUE(!model.link_running(1));
  run.tick();
  EXPECT_TRUE(model.link_running(1));
  EXPECT_EQ(model.floor_time(1), m);

  model.finish();
  const auto& singles = model.singles();
  EXPECT_EQ(singles.size(), 5u);
  if (singles.size() == 5) {
    EXPECT_TRUE(singles[0].fate == Fate::kKept);
    EXPECT_TRUE(singles[1].fate == Fate::kLate);
    EXPECT_EQ(singles[1].late_margin, -1);
    EXPECT_TRUE(!singles[1].late_ambiguous);
    EXPECT_EQ(singles[0].skew, skew + 1);
    EXPECT_TRUE(singles[2].fate == Fate::kKept);
    EXPECT_TRUE(singles[3].fate == Fate::kKept);
    EXPECT_TRUE(singles[4].fate == Fate::kLate);
  }
  EXPECT_EQ(model.counters().global[kCntLate], 2);
  EXPECT_TRUE(model.warnings().late_ambiguous == 0);
}

// a backlog that ends when its link catches up, and one that a module leaves idle

void test_backlog_end() {
  PortRun run;
  Model& model = run.model;
  const uint64_t t0 = kStart;
  const uint64_t skew = 128000;

  run.tick();
  uint64_t write = run.cycle - 1;
  model.set_link_enable(0x3);
  while (run.cycle < write + kStartCycles) run.tick();
  run.tick(0x3, ~0u, {{0, heartbeat(t0)}, {1, heartbeat(t0)}});
  for (int i = 0; i < 12; ++i) run.tick();
  EXPECT_EQ(model.floor_time(0), t0 - skew);

  // link 0 held while link 1 moves M on by S + 35840
  for (uint64_t k = 1; k <= 40; ++k) run.tick(0x3, 0x2, {{1, heartbeat(t0 + 4096 * k)}});
  for (int i = 0; i < 12; ++i) run.tick(0x3, 0x2, {{1, heartbeat(t0 + 4096 * 40)}});
  EXPECT_EQ(model.m_time(), t0 + 4096 * 40);
  EXPECT_EQ(model.stall_cycles(), 0u);

  // released with a bubble, still behind M - S, then caught up at exactly M - S
  const uint64_t caught = t0 + 4096 * 40 - skew;
  run.tick(0x1, ~0u, {{0, single_beat(t0 + 100, 1, 511)}});
  run.tick(0x0);
  run.tick(0x1, ~0u, {{0, single_beat(t0 + 16000, 1, 511)}});
  run.tick(0x1, ~0u, {{0, single_beat(t0 + 32000, 1, 511)}});
  run.tick(0x1, ~0u, {{0, single_beat(caught - 1, 1, 511)}});
  EXPECT_TRUE(model.link_backlogged(0));
  EXPECT_EQ(model.floor_time(0), t0 - skew);
  run.tick(0x1, ~0u, {{0, single_beat(caught, 1, 511)}});
  EXPECT_TRUE(model.link_backlogged(0));
  run.tick();
  EXPECT_TRUE(!model.link_backlogged(0));
  EXPECT_EQ(model.floor_time(0), caught);

  // the floor follows M again once the backlog has ended
  for (uint64_t k = 41; k <= 52; ++k) run.tick(0x2, ~0u, {{1, heartbeat(t0 + 4096 * k)}});
  run.tick(0x1, ~0u, {{0, single_beat(caught + 100, 1, 511)}});

  // a backlog that 15 idle cycles keep and the 16th ends
  run.tick(0x3, 0x2, {{1, heartbeat(t0 + 4096 * 52)}});
  uint64_t held = model.floor_time(0);
  for (uint64_t k = 53; k <= 67; ++k) run.tick(0x2, ~0u, {{1, heartbeat(t0 + 4096 * k)}});
  EXPECT_TRUE(model.link_backlogged(0));
  EXPECT_EQ(model.floor_time(0), held);
  run.tick(0x2, ~0u, {{1, heartbeat(t0 + 4096 * 68)}});
  EXPECT_TRUE(model.link_backlogged(0));
  run.tick();
  EXPECT_TRUE(!model.link_backlogged(0));
  EXPECT_TRUE(model.floor_time(0) > held);

  model.finish();
  const auto& singles = model.singles();
  EXPECT_EQ(singles.size(), 6u);
  if (singles.size() == 6) {
    for (int i = 0; i < 5; ++i) EXPECT_TRUE(singles[i].fate == Fate::kKept);
    EXPECT_TRUE(singles[5].fate == Fate::kLate);
  }
  EXPECT_EQ(model.counters().global[kCntLate], 1);
}

// the lag check runs in every cycle, also for a link without a reference after 16 jumps

void test_lag_check() {
  Bank bank = open_bank(kTakeAll);
  Scan scan(bank);
  const uint64_t far = kStart + (uint64_t(1) << 40) + 5;
  for (int i = 0; i < 16; ++i) scan.model.beat(0, heartbeat(kStart + 20000 + uint64_t(i)));
  EXPECT_TRUE(!scan.model.link_reference(0));
  EXPECT_TRUE(scan.model.link_p_valid(0));
  scan.model.beat(0, heartbeat(far));
  EXPECT_TRUE(scan.model.link_p_valid(0));
  EXPECT_EQ(scan.model.m_time(), kStart);

  // link 1, enabled again, takes M 2^36 + 1000 ahead, and links 0 and 3 lose P without a beat
  uint64_t ahead = kStart + (uint64_t(1) << 36) + 1000;
  scan.model.set_link_enable(0xFFFFFFFDu);
  scan.model.set_link_enable(0xFFFFFFFFu);
  scan.model.beat(1, heartbeat(ahead));
  EXPECT_TRUE(scan.model.link_p_valid(3));
  scan.model.beat(2, heartbeat(ahead - 100));
  EXPECT_TRUE(!scan.model.link_p_valid(0));
  EXPECT_TRUE(!scan.model.link_p_valid(3));
  EXPECT_TRUE(!scan.model.link_reference(3));
  EXPECT_TRUE(scan.model.link_p_valid(2));

  // the far heartbeat now sets P
  scan.model.beat(0, heartbeat(far));
  EXPECT_TRUE(scan.model.link_reference(0));
  EXPECT_EQ(scan.model.m_time(), far & kTimeMask);
  scan.model.finish();
  EXPECT_EQ(scan.count(kCntOutOfOrder), 17);
  EXPECT_EQ(scan.model.counters().link_loss[0], 17);
}

void test_links_and_options() {
  Bank bank = open_bank(kTakeAll);
  bank.control = 0xF00;

  // link 0 lags M by more than 2^36 LSB and needs a new heartbeat. Link 1 is enabled again so
  // that its first heartbeat can be far ahead.
  {
    Scan scan(bank);
    uint64_t ahead = kStart + (uint64_t(1) << 36) + 1000;
    scan.model.set_link_enable(0xFFFFFFFDu);
    scan.model.set_link_enable(0xFFFFFFFFu);
    scan.model.beat(1, heartbeat(ahead));
    scan.single(0, 0, 0, kStart + 10);
    scan.model.beat(0, heartbeat(ahead - 100));
    scan.model.beat(16, heartbeat(ahead - 100));
    scan.single(0, 0, 0, ahead - 50);
    scan.single(16, 0, 0, ahead);
    scan.end(ahead + 20000 * kNs);
    EXPECT_TRUE(scan.model.singles()[0].fate == Fate::kNoReference);
    EXPECT_TRUE(scan.model.singles()[1].fate == Fate::kKept);
    EXPECT_EQ(scan.count(kCntNoReference), 1);
  }

  // link 2 enabled late gets its floor at M, and needs a heartbeat first
  {
    Global global;
    global.link_enable = 0x3;
    Model model(global);
    model.set_bank(kActive, bank);
    for (unsigned crystal = 0; crystal < 4096; ++crystal)
      model.set_table(kActive, crystal, plain_entry().to_u64());
    model.beat(0, heartbeat(kStart));
    model.beat(1, heartbeat(kStart + 1000 * kNs));
    model.beat(2, heartbeat(kStart));
    model.set_link_enable(0x7);
    model.beat(2, single_beat(kStart + 10, 0, 511));
    model.beat(2, heartbeat(kStart + 20));
    model.beat(2, single_beat(kStart + 30, 0, 511));
    heartbeats(model, 2, kStart + 30, kStart + 1000 * kNs + 100);
    model.beat(2, single_beat(kStart + 1000 * kNs + 200, 0, 511));
    model.finish();
    const auto& singles = model.singles();
    EXPECT_TRUE(singles[0].fate == Fate::kNoReference);
    EXPECT_TRUE(singles[1].fate == Fate::kLate);
    EXPECT_TRUE(singles[2].fate == Fate::kKept);
    EXPECT_EQ(model.counters().global[kCntLinkDisabled], 1);
  }

  // without the delayed window or the histogrammer
  for (int option = 0; option < 2; ++option) {
    Global global;
    global.link_enable = 0xFFFFFFFFu;
    global.delayed_en = option != 0;
    global.hist_en = option == 0;
    Model model(global);
    Bank delayed = bank;
    delayed.delay = 1000;
    model.set_bank(kActive, delayed);
    for (unsigned crystal = 0; crystal < unsigned(kCrystals); ++crystal)
      model.set_table(kActive, crystal, plain_entry().to_u64());
    uint64_t t0 = kStart + 1000 * kNs;
    for (int link = 0; link < kMaxLinks; ++link) model.beat(link, heartbeat(t0 - 2000));
    model.beat(5, single_beat(t0 - 1000, 0, 511));
    model.beat(0, single_beat(t0, 0, 511));
    model.beat(16, single_beat(t0 + 20, 0, 511));
    model.arm_switch(t0 + 100 * kNs, false, true, false, 3);
    for (int link = 0; link < kMaxLinks; ++link) heartbeats(model, link, t0 + 20, t0 + 10000 * kNs);
    model.finish();
    EXPECT_EQ(model.counters().global[kCntPrompts], 1);
    // (o, d) only, because the member at t0 + 20 is not before t_d + D = t0
    EXPECT_EQ(model.counters().global[kCntDelayeds], option == 0 ? 0 : 1);
    EXPECT_EQ(model.hist().size(), option == 0 ? 1u : 0u);
    EXPECT_EQ(model.counters().global[kCntHistIncr], option == 0 ? 1 : 0);
    EXPECT_EQ(model.irq_raw(), option == 0 ? 0x3u : 0x1u);
    EXPECT_EQ(model.status(), 0x1u);
  }

  // tables survive a reset, everything else returns to its reset value
  {
    Global global;
    global.link_enable = 0x1;
    Model model(global);
    CalEntry entry = plain_entry();
    entry.time_offset = 17;
    model.set_table(kActive, 5, entry.to_u64());
    model.beat(0, heartbeat(kStart));
    model.reset();
    model.set_link_enable(0x1);
    model.beat(0, heartbeat(kStart));
    model.beat(0, single_beat(kStart + 100, 5, 511));
    model.finish();
    EXPECT_EQ(model.singles().size(), 1u);
    EXPECT_EQ(model.singles()[0].cal_time, kStart + 117);
    EXPECT_EQ(model.warnings().unwritten_table_entries, 0u);
  }
}

// HistEn = 0 and DelayedEn = 0, from the constructor and from the BUILD register

void test_build_options() {
  Bank bank = open_bank(kTakeAll);
  bank.control = 0xF00;
  bank.delay = 1000;
  bank.hist_delayed_base = 0x100000;

  // a prompt pair, a delayed pair, a take-all delayed window over 16 and a lost window
  auto drive = [&](Model& model) {
    model.set_bank(kActive, bank);
    model.set_bank(kShadow, bank);
    for (unsigned crystal = 0; crystal < unsigned(kCrystals); ++crystal) {
      model.set_table(kActive, crystal, plain_entry().to_u64());
      model.set_table(kShadow, crystal, plain_entry().to_u64());
    }
    model.set_link_enable(0xFFFFFFFFu);
    uint64_t t0 = kStart + 1000 * kNs;
    for (int link = 0; link < kMaxLinks; ++link) model.beat(link, heartbeat(t0 - 2000));
    model.beat(5, single_beat(t0 - 1000, 0, 511));
    model.beat(0, single_beat(t0, 0, 511));
    model.beat(16, single_beat(t0 + 20, 0, 511));

    uint64_t t1 = t0 + 100 * kNs;
    for (int link = 0; link < kMaxLinks; ++link) model.beat(link, heartbeat(t1 - 2000));
    for (unsigned i = 0; i < 17; ++i) model.beat(int(i), single_beat(t1 - 1000 + 8 * i, 16, 511));
    model.beat(20, single_beat(t1, 0, 511));

    uint64_t t2 = t1 + 100 * kNs;
    for (int link = 0; link < kMaxLinks; ++link) model.beat(link, heartbeat(t2 - 2000));
    model.beat(21, single_beat(t2 - 1000 + 10, 0, 511));
    for (unsigned i = 0; i < 600; ++i)
      model.beat(int(i % 8), single_beat(t2 - 600 + i / 8, 32, 400 + i % 5));
    model.beat(22, single_beat(t2, 0, 511));

    model.arm_switch(t2 + 100 * kNs, false, true, false, 3);
    for (int link = 0; link < kMaxLinks; ++link) heartbeats(model, link, t2, t2 + 10000 * kNs);
    model.finish();
  };

  // reference with both present
  Model full;
  drive(full);
  const auto& all = full.counters().global;
  EXPECT_EQ(all[kCntPrompts], 1);
  EXPECT_EQ(all[kCntDelayeds], 1);
  EXPECT_EQ(all[kCntDelayedOver], 1);
  EXPECT_EQ(all[kCntHistoryLost], 1);
  EXPECT_EQ(all[kCntPromptOver], 2);
  EXPECT_EQ(all[kCntHistIncr], 2);
  EXPECT_TRUE(!full.counters().known[kCntHistLost]);
  EXPECT_EQ(full.irq_raw() & Model::kIrqKnown, 0x3u);

  for (uint32_t build : {0x020u, 0x120u, 0x220u}) {
    bool hist = (build >> 8) & 1;
    bool delayed = (build >> 9) & 1;
    Global global = Global::from_build(build);
    EXPECT_EQ(global.num_links, 32);
    EXPECT_EQ(global.hist_en, hist);
    EXPECT_EQ(global.delayed_en, delayed);

    Model constructed(global);
    Model configured;
    configured.set_build(build);
    EXPECT_EQ(configured.build().hist_en, hist);
    EXPECT_EQ(configured.build().delayed_en, delayed);
    for (Model* model : {&constructed, &configured}) {
      drive(*model);
      const Counters& counters = model->counters();
      EXPECT_EQ(counters.global[kCntPrompts], 1);
      EXPECT_EQ(counters.global[kCntPromptOver], 2);
      EXPECT_EQ(counters.global[kCntDelayeds], delayed ? 1 : 0);
      EXPECT_EQ(counters.global[kCntDelayedOver], delayed ? 1 : 0);
      EXPECT_EQ(counters.global[kCntHistoryLost], delayed ? 1 : 0);
      EXPECT_EQ(counters.global[kCntHistIncr], hist ? 1 + (delayed ? 1 : 0) : 0);
      EXPECT_EQ(counters.global[kCntHistSat], 0);
      EXPECT_EQ(counters.known[kCntHistLost], !hist);
      EXPECT_EQ(model->hist().size(), hist ? 1u + (delayed ? 1u : 0u) : 0u);
      size_t delayed_records = 0;
      for (const Record& record : model->records()) delayed_records += record.kind == kRecDelayed;
      EXPECT_EQ(delayed_records, delayed ? 1u : 0u);
      for (const Event& event : model->events()) {
        EXPECT_TRUE(!event.to_hist || hist);
        EXPECT_TRUE(!event.delayed || delayed);
      }
      EXPECT_EQ(model->irq_raw() & Model::kIrqKnown, hist ? 0x3u : 0x1u);
      EXPECT_TRUE(model->warnings().notes.empty());
    }

    // reset keeps the build
    configured.reset();
    EXPECT_EQ(configured.build().hist_en, hist);
    EXPECT_EQ(configured.build().delayed_en, delayed);
    EXPECT_TRUE(configured.counters().known[kCntHistLost] == !hist);
  }

  // a reduced build has no links or table entries past NumLinks
  Model reduced;
  reduced.set_build(0x008);
  EXPECT_EQ(reduced.build().num_links, 8);
  reduced.set_link_enable(0xFFFFFFFFu);
  reduced.set_table(kActive, 8 * 1024, plain_entry().to_u64());
  reduced.beat(8, heartbeat(kStart));
  reduced.beat(8, single_beat(kStart + 10, 0, 511));
  reduced.beat(7, heartbeat(kStart));
  reduced.beat(7, single_beat(kStart + 10, 0, 511));
  reduced.finish();
  EXPECT_EQ(reduced.singles().size(), 1u);
  EXPECT_EQ(reduced.counters().global[kCntLinkDisabled], 0);
  EXPECT_EQ(reduced.warnings().unwritten_table_entries, 1u);

  // a build changed after beats is noted
  Model late;
  late.set_link_enable(1);
  late.beat(0, heartbeat(kStart));
  late.set_build(0x020);
  EXPECT_EQ(late.warnings().notes.size(), 1u);
}

// a late arm with the cut time read from the design

void test_late_cut() {
  Bank bank = open_bank(kTakeAll);
  Scan scan(bank);
  uint64_t t_switch = kStart + 1000 * kNs;
  scan.single(0, 0, 0, t_switch + 100);
  scan.single(0, 0, 0, t_switch + 300 * kNs);
  scan.all_heartbeats(t_switch + 4000 * kNs);
  scan.model.arm_switch(t_switch, false, false, true, 2);
  scan.model.set_late_cut(0, t_switch + 200 * kNs);
  scan.end(t_switch + 10000 * kNs);
  const Switch& sw = scan.model.switches()[0];
  EXPECT_TRUE(sw.late);
  EXPECT_EQ(sw.cut_time, t_switch + 200 * kNs);
  EXPECT_EQ(scan.model.singles()[0].epoch, 0u);
  EXPECT_EQ(scan.model.singles()[1].epoch, 1u);
  EXPECT_EQ(scan.model.records().size(), 1u);
  EXPECT_EQ(scan.model.records()[0].word, encode_marker(kRecGate, true, 2, t_switch + 200 * kNs));
  EXPECT_EQ(scan.model.irq_raw() & Model::kIrqKnown, 0x5u);
  EXPECT_EQ(scan.model.status(), 0x11u);
}

// the beat order across links changes nothing while every link stays within S, even
// across the 48-bit wrap

void test_order_independence() {
  struct Hit {
    int link;
    uint64_t time;
    unsigned local;
    unsigned energy;
  };
  std::mt19937_64 random(7);
  uint64_t start = kTimeMask - 200000;
  std::vector<Hit> hits;
  uint64_t time = start + 1000;
  for (int i = 0; i < 5000; ++i) {
    time += random() % 300;
    hits.push_back({int(random() % 32), time & kTimeMask, unsigned(random() % 1024),
                    350 + unsigned(random() % 300)});
  }

  auto run = [&](bool by_link) {
    Bank bank = open_bank(kTakeAll);
    bank.delay = 3000;
    bank.control = 0xF00;
    bank.stride_view = 600;
    bank.stride_radial = 1;
    auto scan = std::make_unique<Scan>(bank, start);
    std::vector<Hit> order = hits;

    // per link in 500 ns slices, links one after the other
    if (by_link)
      std::stable_sort(order.begin(), order.end(), [&](const Hit& a, const Hit& b) {
        uint64_t slice_a = ((a.time - start) & kTimeMask) / (500 * kNs);
        uint64_t slice_b = ((b.time - start) & kTimeMask) / (500 * kNs);
        if (slice_a != slice_b) return slice_a < slice_b;
        return a.link > b.link;
      });
    for (const Hit& hit : order) {
      scan->keep_alive(unsigned(hit.link), hit.time);
      scan->model.beat(hit.link, single_beat(hit.time, hit.local, hit.energy));
    }
    scan->end(time + 20000 * kNs);
    return scan;
  };

  auto first = run(false);
  auto second = run(true);
  std::vector<uint64_t> words;
  for (const Record& record : second->model.records()) words.push_back(record.word);
  EXPECT_TRUE(compare_records(first->model.records(), words).empty());
  EXPECT_TRUE(first->model.hist() == second->model.hist());
  EXPECT_EQ(first->count(kCntLate), 0);
  EXPECT_EQ(second->count(kCntLate), 0);
  EXPECT_EQ(first->count(kCntMerged), 5000);
  EXPECT_TRUE(first->count(kCntPrompts) > 100);
  EXPECT_TRUE(first->count(kCntDelayeds) > 100);
  EXPECT_TRUE(first->model.warnings().clean());
}

// 100,000 random singles

void test_speed() {
  Bank bank = open_bank(kTakeAll);
  Scan scan(bank);
  std::mt19937_64 random(1);
  uint64_t time = kStart + 1000 * kNs;
  auto begin = std::chrono::steady_clock::now();
  for (int i = 0; i < 100000; ++i) {
    time += random() % 400;
    unsigned link = unsigned(random() % 32);
    scan.model.beat(int(link), heartbeat(time));
    scan.single(link, unsigned(random() % 64), unsigned(random() % 16), time,
                400 + unsigned(random() % 200));
  }
  scan.end(time + 10000 * kNs);
  double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("100000 singles: %.3f s, %llu prompts, %llu delayeds\n", seconds,
              static_cast<unsigned long long>(scan.count(kCntPrompts)),
              static_cast<unsigned long long>(scan.count(kCntDelayeds)));
  EXPECT_EQ(scan.count(kCntMerged), 100000);
}

}  // namespace

int main() {
  test_window_edge();
  test_prompt_multiples();
  test_delayed_multiples();
  test_delayed_take_all_members();
  test_lor_examples();
  test_time_extension();
  test_late();
  test_epoch_switch();
  test_saturation();
  test_history();
  test_history_start();
  test_forward_jump();
  test_lag_check();
  test_port_timing();
  test_backlog_end();
  test_build_options();
  test_links_and_options();
  test_late_cut();
  test_order_independence();
  test_compare();
  test_calibration();
  test_speed();
  if (failures) {
    std::printf("model self-test: %d failures\n", failures);
    return 1;
  }
  std::printf("model self-test: pass\n");
  return 0;
}
