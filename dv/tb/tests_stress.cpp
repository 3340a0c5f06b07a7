#include <algorithm>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "probe.h"
#include "tests.h"

namespace {

constexpr uint64_t kRingBase = 0x0010000000ull;
constexpr uint64_t kPromptBase = 0x0100000000ull;
constexpr uint64_t kDelayedBase = 0x0200000000ull;
constexpr uint64_t kFrameStep = 0x10000000ull;
constexpr int64_t kNs = kLsbPerNs;
constexpr int64_t kUs = 1000 * kNs;

using Random = std::mt19937_64;

int64_t uniform(Random& rng, int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(rng);
}

double uniform_real(Random& rng, double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(rng);
}

int64_t difference(uint64_t a, uint64_t b) {
  return static_cast<int64_t>(((a - b) & kTimeMask) << 16) >> 16;
}

bool chance(Random& rng, double probability) {
  return std::bernoulli_distribution(probability)(rng);
}

std::vector<Source> phantom(Random& rng) {
  std::vector<Source> sources;
  for (int i = 0; i < 2; i++) {
    Source point;
    point.x0 = uniform_real(rng, -15, 15);
    point.y0 = uniform_real(rng, -15, 15);
    point.z0 = uniform_real(rng, -5, 5);
    sources.push_back(point);
  }
  Source line;
  line.line = true;
  line.x0 = -12;
  line.y0 = uniform_real(rng, -10, 10);
  line.z0 = -4;
  line.x1 = 14;
  line.y1 = uniform_real(rng, -10, 10);
  line.z1 = 4;
  sources.push_back(line);
  return sources;
}

// window, delay, policy and outputs of one epoch, with the buffers of its frame
fc::Bank random_bank(Random& rng, unsigned frame) {
  fc::Bank bank;
  bank.window = static_cast<uint32_t>(uniform(rng, 64, 512));
  bank.delay = static_cast<uint32_t>(uniform(rng, 3200, 32000));
  bank.radial = chance(rng, 0.5) ? 256 : 128;
  uint32_t outputs = static_cast<uint32_t>(uniform(rng, 1, 15)) << 8;
  bank.control = outputs | static_cast<uint32_t>(uniform(rng, 0, 2));
  if (chance(rng, 0.2)) bank.control |= regs::kControlPileupReject;
  bank.tof_bins = static_cast<uint32_t>(uniform(rng, 1, 16));
  bank.tof_half = 200;
  bank.tof_recip = 65536 / 25;
  bank.hist_prompt_base = kPromptBase + frame * kFrameStep;
  bank.hist_delayed_base = kDelayedBase + frame * kFrameStep;
  bank.stride_radial = 16;
  bank.stride_view = 256 * 16;
  bank.stride_plane = 256 * 256 * 16;
  return bank;
}

uint64_t moved_entry(ScanGenerator& generator, uint32_t crystal, Random& rng, int time_step) {
  CalibrationEntry entry = generator.calibration(crystal);
  int step = static_cast<int>(uniform(rng, -time_step, time_step));
  entry.time_offset = std::clamp(entry.time_offset + step, -250, 250);
  entry.energy_offset += static_cast<int>(uniform(rng, -12, 12));
  return entry.encode();
}

// model calls made while a cancel near the firing is pending, replayed onto the copy taken
// before the arm when the cancel is accepted
enum class CallKind { kBeat, kCycle, kEnable };

struct ModelCall {
  CallKind kind;
  uint64_t cycle;
  uint32_t tvalid;
  uint32_t tready;
  int link;
  uint64_t data;
};

enum class SwitchKind { kNormal, kLate, kCancelEarly, kCancelNear };

// The histogrammer takes at least the rated 40 M increments/s while one waits, so an event p waits
// at most
//   B(p) = max over q <= p of ((h(p) - h(q)) / R - (e(p) - min of e(r) for q <= r <= p))
// behind the increments ahead of it in output order (Fuchu-CDU interface, section Histogram). This
// gives the largest B(p) among the events below a raw time, from the model finished on a copy, as
// the scan goes on. A stack of the runs of q that share one minimum of e keeps it linear.
double backlog_below_ns(const Bench& bench, uint64_t time) {
  constexpr double kRatedIncrementsPerCycle = 40.0 / 425.0;
  fc::Model model = *bench.model;
  model.finish();
  const auto& singles = model.singles();
  const auto& events = model.events();

  struct Run {
    double lowest_entry;
    double best_start;
    double best_below;
  };
  std::vector<Run> runs;
  double queued = 0;
  double worst = 0;
  for (size_t index : model.event_order()) {
    const fc::Event& event = events[index];
    const fc::Single& first = singles[event.single_a];
    const fc::Single& second = singles[event.single_b];
    uint64_t seq = std::max(first.seq, second.seq);
    if (event.reject != fc::Reject::kNone || seq >= bench.beat_cycles.size()) continue;
    uint64_t raw = difference(first.raw_time, second.raw_time) < 0 ? second.raw_time
                                                                   : first.raw_time;
    if (difference(raw, time) >= 0) continue;

    double entry = static_cast<double>(bench.beat_cycles[seq]);
    double wait_ahead = queued / kRatedIncrementsPerCycle;
    Run run{entry, -wait_ahead, 0};
    while (!runs.empty() && runs.back().lowest_entry >= entry) {
      run.best_start = std::max(run.best_start, runs.back().best_start);
      runs.pop_back();
    }
    run.best_below = run.lowest_entry + run.best_start;
    if (!runs.empty()) run.best_below = std::max(run.best_below, runs.back().best_below);
    runs.push_back(run);
    worst = std::max(worst, wait_ahead + run.best_below - entry);
    if (event.to_hist) queued++;
  }
  return cycles_to_ns(worst);
}

const char* kind_name(SwitchKind kind) {
  switch (kind) {
    case SwitchKind::kNormal:
      return "switch";
    case SwitchKind::kLate:
      return "late arm";
    case SwitchKind::kCancelEarly:
      return "early cancel";
    case SwitchKind::kCancelNear:
      return "cancel near firing";
  }
  return "";
}

std::string test_stress_mix(const TestArgs& args) {
  Bench bench(args.seed, 32);
  Random rng(args.seed * 0x9E3779B97F4A7C15ull + 17);
  bench.start();
  probe_log().clear();
  auto& generator = bench.generator;
  auto& memory = bench.h.memory;

  // scan and links
  uint32_t mask = 0;
  int link_count = static_cast<int>(uniform(rng, 16, 32));
  std::vector<int> order(32);
  for (int i = 0; i < 32; i++) order[i] = i;
  std::shuffle(order.begin(), order.end(), rng);
  for (int i = 0; i < link_count; i++) mask |= 1u << order[i];

  ScanConfig config;
  config.rate_mcps = uniform_real(rng, 80, 340) * link_count / 32;
  config.duration_us = 60;
  config.sources = phantom(rng);
  config.link_mask = mask;
  if (chance(rng, 0.5)) {
    config.hot_link = order[0];
    config.hot_rate_mcps = uniform_real(rng, 10, 25);
  }
  auto singles = generator.generate(config, 0);

  // memory and ring
  memory.aw_ready_rate = uniform_real(rng, 0.3, 1.0);
  memory.w_ready_rate = uniform_real(rng, 0.3, 1.0);
  memory.ar_ready_rate = uniform_real(rng, 0.3, 1.0);
  memory.latency = static_cast<unsigned>(uniform(rng, 32, 300));
  memory.response_jitter = static_cast<unsigned>(uniform(rng, 0, 64));
  // small enough to wrap several times, large enough not to fill between reads
  const uint32_t ring_size = config.rate_mcps < 150 ? 2048 : 4096;
  bench.poll_interval = static_cast<uint64_t>(uniform(rng, 64, 128));

  // both table banks hold every crystal of the scan, so any table swap finds its entries
  unsigned frame = 0;
  fc::Bank current = random_bank(rng, frame);
  bench.set_globals(128000, 64, 43);
  bench.write_active_bank(current);
  bench.load_table(singles, true);
  bench.load_table(singles, false);
  bench.setup_ring(kRingBase, ring_size);
  bench.apb.write(regs::kIrqEnable, 0xFF);

  const int64_t spread = uniform(rng, 500, 1900) * kNs;
  bench.set_skews(spread);
  for (int i = 0; i < 32; i++) {
    LinkDriver& link = bench.h.links[i];
    link.heartbeat_min = uniform(rng, 8, 20) * kNs;
    link.heartbeat_max = uniform(rng, 24, 56) * kNs;
  }
  bench.set_link_enable(mask);
  const int64_t start = bench.scan_start();
  for (auto& single : singles) {
    single.raw_time += start;
    single.true_time += start;
  }
  const int64_t end = start + static_cast<int64_t>(config.duration_us * kUs);

  // one link falls silent for longer than the skew bound, so its backlog comes late
  const int silent = order[static_cast<size_t>(uniform(rng, 1, link_count - 1))];
  LinkDriver& silent_link = bench.h.links[silent];
  silent_link.silent_from = start + uniform(rng, 3, 50) * kUs - silent_link.skew;
  silent_link.silent_until = silent_link.silent_from + uniform(rng, 2200, 4000) * kNs;

  std::map<uint32_t, std::vector<int64_t>> crystal_times;
  for (const auto& single : singles) crystal_times[single.crystal()].push_back(single.raw_time);
  std::vector<uint32_t> crystals;
  for (auto& [crystal, times] : crystal_times) {
    std::sort(times.begin(), times.end());
    crystals.push_back(crystal);
  }
  auto any_crystal = [&]() {
    int64_t last = static_cast<int64_t>(crystals.size()) - 1;
    return crystals[static_cast<size_t>(uniform(rng, 0, last))];
  };

  // Links drop out and rejoin at planned times. The block discards the singles in a link FIFO at
  // the disable, which the model cannot place, so each link is kept free of singles from 10 us
  // before its drop until 1 us after it rejoins. A single can wait in its FIFO for the skew
  // bound, the spread, a silent link and a write stall all at once.
  struct Drop {
    int link;
    int64_t off;
    int64_t on;
    bool done_off;
    bool done_on;
  };
  std::vector<Drop> plan;
  for (int k = 0, count = static_cast<int>(uniform(rng, 1, 5)); k < count; k++) {
    int link = order[static_cast<size_t>(uniform(rng, 1, link_count - 1))];
    if (link == silent) continue;
    int64_t at = start + bench.max_skew() + uniform(rng, 4, 52) * kUs;
    plan.push_back({link, at, at + uniform(rng, 300, 2500) * kNs, false, false});
  }
  auto quiet = [&](const ScanSingle& single) {
    for (const Drop& drop : plan) {
      int64_t skew = bench.h.links[drop.link].skew;
      int64_t from = drop.off - skew - bench.max_skew() - 10 * kUs;
      if (single.link == drop.link && single.raw_time >= from &&
          single.raw_time < drop.on - skew + 1 * kUs) {
        return true;
      }
    }
    return false;
  };
  singles.erase(std::remove_if(singles.begin(), singles.end(), quiet), singles.end());
  bench.queue(singles);

  // write-channel stalls of up to 1.4 us at random times
  const double aw_rate = memory.aw_ready_rate, w_rate = memory.w_ready_rate;
  uint64_t stall_until = 0;
  size_t stalls = 0;
  bool recording = false;
  std::vector<ModelCall> calls;
  auto set_enable = [&](uint32_t links) {
    bench.set_link_enable(links);
    if (recording) calls.push_back({CallKind::kEnable, 0, links, 0, 0, 0});
  };
  size_t drops = 0;
  auto step = [&]() {
    bench.run(16);
    const int64_t now = bench.h.now_time();
    for (Drop& drop : plan) {
      if (!drop.done_off && now >= drop.off) {
        drop.done_off = true;
        if (now > drop.off + 1 * kUs) continue;
        set_enable(bench.link_mask & ~(1u << drop.link));
        drops++;
      }
      if (drop.done_off && !drop.done_on && now >= drop.on) {
        drop.done_on = true;
        set_enable(bench.link_mask | 1u << drop.link);
      }
    }
    if (bench.h.cycle >= stall_until && chance(rng, 0.01)) {
      stall_until = bench.h.cycle + static_cast<uint64_t>(uniform(rng, 50, 600));
      stalls++;
    }
    bool hold = bench.h.cycle < stall_until;
    memory.aw_ready_rate = hold ? 0 : aw_rate;
    memory.w_ready_rate = hold ? 0 : w_rate;
  };
  auto run_to = [&](int64_t time) {
    while (bench.h.now_time() < time) step();
  };
  auto busy = [&]() { return (bench.apb.read(regs::kStatus) & regs::kStatusBusy) != 0; };

  // recording of model calls for a cancel that may lose against the firing
  auto base_beat = bench.h.on_beat;
  auto base_cycle = bench.h.on_cycle;
  bench.h.on_beat = [&](const AcceptedBeat& beat) {
    base_beat(beat);
    if (recording) calls.push_back({CallKind::kBeat, 0, 0, 0, beat.link, beat.data});
  };
  bench.h.on_cycle = [&](uint64_t cycle, uint32_t tvalid, uint32_t tready) {
    base_cycle(cycle, tvalid, tready);
    if (recording) calls.push_back({CallKind::kCycle, cycle, tvalid, tready, 0, 0});
  };

  // the ring is read between table entries, as a long run of APB writes would otherwise fill it
  size_t entries_written = 0;
  auto write_entry = [&](bool active, uint32_t crystal, uint64_t entry) {
    bench.apb.load_table(active, {{crystal, entry}});
    bench.model->set_table(active ? fc::kActive : fc::kShadow, crystal, entry);
    if (++entries_written % 8 == 0) bench.reader.poll();
  };

  std::vector<std::vector<uint32_t>> snapshots;
  std::map<std::string, size_t> tally;
  std::vector<bool> expect_late;
  std::vector<std::pair<size_t, uint64_t>> late_cuts;
  size_t active_writes = 0;
  uint32_t number = 0x100;
  int64_t next_slot = start + uniform(rng, 1, 3) * kUs;

  // A switch must be done 40 us after its slot, later by the backlog of the events below its T.
  // The backlog is only worked out once the 40 us have run out.
  uint64_t pending_time = 0;
  double backlog_used_ns = 0;
  int64_t late_backlog = 0;
  auto wait_done = [&](int64_t from, const char* what) {
    int64_t limit = from + 40 * kUs;
    bool extended = false;
    while (busy()) {
      if (bench.h.now_time() > limit) {
        if (extended) fail(what);
        double backlog = backlog_below_ns(bench, pending_time);
        backlog_used_ns = std::max(backlog_used_ns, backlog);
        limit += static_cast<int64_t>(backlog) * kNs;
        extended = true;
        continue;
      }
      step();
    }
  };

  while (next_slot < end - 5 * kUs) {
    run_to(next_slot);
    wait_done(next_slot, "a switch was not done within 40 us and its backlog");

    // counters mid-scan
    if (chance(rng, 0.5)) snapshots.push_back(bench.snapshot_counters());

    // the active bank window is closed during traffic
    bench.apb.write_refused(regs::kActiveBank + regs::kBankWindow, 300);

    // a few active table entries of crystals with no single in flight
    if (chance(rng, 0.6)) {
      const int64_t now = bench.h.now_time();
      std::vector<std::pair<uint32_t, uint64_t>> entries;
      for (int tries = 0; tries < 200 && entries.size() < 8; tries++) {
        uint32_t crystal = any_crystal();
        const auto& times = crystal_times[crystal];
        int64_t from = now - bench.max_skew() - 10 * kUs;
        auto near = std::lower_bound(times.begin(), times.end(), from);
        if (near != times.end() && *near < now + 4 * kUs) continue;
        if (std::any_of(entries.begin(), entries.end(),
                        [&](const auto& entry) { return entry.first == crystal; }))
          continue;
        entries.push_back({crystal, moved_entry(generator, crystal, rng, 0)});
      }
      std::sort(entries.begin(), entries.end());
      for (const auto& [crystal, entry] : entries) write_entry(true, crystal, entry);
      active_writes += entries.size();
    }

    // next epoch in the shadow bank, and for a swap some inactive table entries
    SwitchKind kind = SwitchKind::kNormal;
    int64_t pick = uniform(rng, 0, 9);
    if (pick == 7) kind = SwitchKind::kLate;
    if (pick == 8) kind = SwitchKind::kCancelEarly;
    if (pick == 9) kind = SwitchKind::kCancelNear;
    uint32_t flags = 0;
    if (chance(rng, 0.6)) flags |= regs::kArmTableSwap;
    if (chance(rng, 0.5)) flags |= regs::kArmNewFrame;
    if (chance(rng, 0.5)) flags |= regs::kArmGate;
    fc::Bank next = random_bank(rng, frame + ((flags & regs::kArmNewFrame) ? 1 : 0));
    bench.write_shadow_bank(next);
    if (flags & regs::kArmTableSwap) {
      std::vector<std::pair<uint32_t, uint64_t>> entries;
      for (int i = 0; i < 40; i++) {
        uint32_t crystal = any_crystal();
        entries.push_back({crystal, moved_entry(generator, crystal, rng, 30)});
      }
      std::sort(entries.begin(), entries.end());
      entries.erase(std::unique(entries.begin(), entries.end(),
                                [](const auto& a, const auto& b) { return a.first == b.first; }),
                    entries.end());
      for (const auto& [crystal, entry] : entries) write_entry(false, crystal, entry);
    }

    // the merge watermark trails the common time by about the largest skew
    const int64_t watermark = bench.h.now_time() - bench.max_skew();
    int64_t time = watermark + uniform(rng, 1000, 4000) * kNs;
    if (kind == SwitchKind::kLate) {
      // A switch is late only once a single at or above T has been calibrated, and the model
      // places a late cut at or above M - S. T goes below both, clear of the model's ambiguous
      // band, and after the first single of the scan. An overloaded histogrammer holds back
      // calibration by up to the backlog, so T also goes below that.
      const int64_t now = bench.h.now_time();
      int64_t merge = now + difference(bench.model->m_time(), static_cast<uint64_t>(now));
      int64_t floor = std::min(watermark, merge - static_cast<int64_t>(bench.skew_register));
      double backlog = backlog_below_ns(bench, static_cast<uint64_t>(now) & kTimeMask);
      backlog_used_ns = std::max(backlog_used_ns, backlog);
      late_backlog = static_cast<int64_t>(backlog) * kNs;
      int64_t past = floor - late_backlog - uniform(rng, 500, 3000) * kNs;
      if (past > start + 200 * kNs) {
        time = past;
      } else {
        kind = SwitchKind::kNormal;
      }
    }
    const uint64_t wrapped = static_cast<uint64_t>(time) & kTimeMask;
    number++;
    tally[kind_name(kind)]++;

    if (kind == SwitchKind::kCancelEarly) {
      bench.apb.arm_switch(wrapped, flags, number);
      run_to(bench.h.now_time() + uniform(rng, 0, 400) * kNs);
      if (bench.apb.transfer(true, regs::kSwitchCancel, 1).error) {
        fail("cancel of switch " + std::to_string(number) + " well before its T was refused");
      }
      next_slot = bench.h.now_time() + uniform(rng, 1, 3) * kUs;
      continue;
    }

    if (kind == SwitchKind::kCancelNear) {
      fc::Model before = *bench.model;
      calls.clear();
      recording = true;
      bench.arm_switch(wrapped, flags, number);
      expect_late.push_back(false);
      run_to(time + bench.max_skew() + uniform(rng, -150, 150) * kNs);
      bool refused = bench.apb.transfer(true, regs::kSwitchCancel, 1).error;
      recording = false;
      if (!refused) {
        *bench.model = before;
        for (const ModelCall& call : calls) {
          if (call.kind == CallKind::kBeat) bench.model->beat(call.link, call.data);
          if (call.kind == CallKind::kCycle) {
            bench.model->cycle(call.cycle, call.tvalid, call.tready);
          }
          if (call.kind == CallKind::kEnable) bench.model->set_link_enable(call.tvalid);
        }
        expect_late.pop_back();
        tally["cancel accepted"]++;
        next_slot = bench.h.now_time() + uniform(rng, 1, 3) * kUs;
        continue;
      }
      tally["cancel refused"]++;
    } else {
      bench.arm_switch(wrapped, flags, number);
      expect_late.push_back(kind == SwitchKind::kLate);
    }
    pending_time = wrapped;

    // a late switch fires at once with a cut that the block picks and the model takes
    if (kind == SwitchKind::kLate) {
      for (int poll = 0; poll < 64 && (bench.apb.read(regs::kStatus) & regs::kStatusArmed);
           poll++) {
      }
      uint64_t cut = bench.apb.read(regs::kCutTimeLo) |
                     (static_cast<uint64_t>(bench.apb.read(regs::kCutTimeHi) & 0xFFFF) << 32);
      int64_t lead = difference(cut, wrapped);
      if (lead < 0 || lead > 8 * kUs + late_backlog) {
        fail("late cut of switch " + std::to_string(number) + " is not shortly after its T");
      }
      bench.model->set_late_cut(expect_late.size() - 1, cut);
      late_cuts.push_back({expect_late.size() - 1, cut});
    }

    current = next;
    if (flags & regs::kArmNewFrame) frame++;
    next_slot = std::max(time + bench.max_skew(), bench.h.now_time()) +
                uniform(rng, 500, 2500) * kNs;
  }

  for (const Drop& drop : plan) run_to(drop.on);
  bench.h.on_beat = base_beat;
  bench.h.on_cycle = base_cycle;
  memory.aw_ready_rate = aw_rate;
  memory.w_ready_rate = w_rate;
  bench.drain();
  wait_done(end + bench.max_skew(), "the last switch never finished");
  fc::Model unresolved = *bench.model;
  bench.model->finish();

  // A late cut taken from the calibration watermark can equal the raw time of the last old
  // single, which then keeps the old tag. The probe shows the tag the block gave such a single.
  // An old tag is modelled by a cut one LSB later, while the markers keep the cut from CUT_TIME.
  size_t resolved = 0;
  std::map<size_t, bool> old_at_cut;
  const ProbeLog& log = probe_log();
  for (const auto& single : bench.model->singles()) {
    if (!single.epoch_ambiguous || single.epoch == 0) continue;
    bool found = false;
    for (const ProbeCal& item : log.cal) {
      int64_t apart = difference(item.cal_time, single.cal_time);
      if (item.token || item.crystal != single.crystal || std::llabs(apart) > 1024) continue;
      if ((item.epoch & 1) == ((single.epoch - 1) & 1)) old_at_cut[single.epoch - 1] = true;
      found = true;
      break;
    }

    // a single that calibration rejected is not in the probe, and the block rejected it too
    bool rejected = single.fate == fc::Fate::kEnergyWindow || single.fate == fc::Fate::kDead ||
                    single.fate == fc::Fate::kPileup;
    resolved += found || rejected;
  }
  std::map<size_t, uint64_t> marker_cuts;
  if (!old_at_cut.empty()) {
    *bench.model = unresolved;
    for (const auto& [index, cut] : late_cuts) {
      bool old = old_at_cut.count(index) != 0;
      bench.model->set_late_cut(index, old ? (cut + 1) & kTimeMask : cut);
      if (old) marker_cuts[index] = cut;
    }
    bench.model->finish();
  }

  // only the lateness of singles near the floor may be left to cycle timing
  const fc::Warnings& warnings = bench.model->warnings();
  if (warnings.epoch_ambiguous > resolved || warnings.reorder_overflow_possible ||
      warnings.reference_loss_ambiguous || warnings.unwritten_table_entries ||
      warnings.late_arm_ambiguous || warnings.history_near_limit) {
    std::string text = "stimulus outside what the model can predict:";
    if (warnings.epoch_ambiguous) text += " epoch_ambiguous";
    if (warnings.reorder_overflow_possible) text += " reorder_overflow_possible";
    if (warnings.reference_loss_ambiguous) text += " reference_loss_ambiguous";
    if (warnings.unwritten_table_entries) text += " unwritten_table_entries";
    if (warnings.late_arm_ambiguous) text += " late_arm_ambiguous";
    if (warnings.history_near_limit) text += " history_near_limit";
    fail(text);
  }
  CheckOptions options;
  options.require_clean_model = false;
  options.latency_target = false;
  options.records = marker_cuts.empty();
  bench.check(options);
  if (!marker_cuts.empty()) {
    std::vector<fc::Record> expected = bench.model->records();
    for (fc::Record& record : expected) {
      auto found = marker_cuts.find(static_cast<size_t>(record.switch_index));
      if (record.kind < fc::kRecFrame || found == marker_cuts.end()) continue;
      fc::DecodedRecord marker = fc::decode_record(record.word);
      record.word = fc::encode_marker(record.kind, marker.late, marker.number, found->second);
    }
    std::string report = fc::compare_records(expected, bench.actual_records);
    if (!report.empty()) {
      std::fprintf(stderr, "%s", report.c_str());
      fail("list mode with the single at a late cut old: " + report.substr(0, 200));
    }
  }

  // every switch the block kept fired, late exactly where it was armed late
  const auto& switches = bench.model->switches();
  if (switches.size() != expect_late.size()) fail("model holds a different number of switches");
  for (size_t k = 0; k < switches.size(); k++) {
    if (!switches[k].fired) fail("switch " + std::to_string(k) + " never fired in the model");
    if (switches[k].late != expect_late[k]) {
      fail("switch " + std::to_string(k) + (expect_late[k] ? " was not late" : " was late"));
    }
  }

  // counters never fall between snapshots
  snapshots.push_back(bench.last_global);
  for (size_t i = 1; i < snapshots.size(); i++) {
    for (size_t c = 0; c < snapshots[i].size(); c++) {
      if (snapshots[i][c] < snapshots[i - 1][c]) {
        fail("COUNT[" + std::to_string(c) + "] fell between snapshots " + std::to_string(i - 1) +
             " and " + std::to_string(i));
      }
    }
  }
  if (bench.reader.records.size() * 8 <= ring_size) fail("list mode never wrapped the ring");

  size_t late = 0;
  for (const auto& single : bench.model->singles()) late += single.fate == fc::Fate::kLate;
  char text[240];
  std::snprintf(text, sizeof text,
                " rate=%.0f links=%d switches=%zu active writes=%zu drops=%zu stalls=%zu late=%zu "
                "ring=%u backlog=%.0f ns",
                config.rate_mcps, link_count, switches.size(), active_writes, drops, stalls, late,
                ring_size, backlog_used_ns);
  std::string summary = bench.summary + text;
  for (const auto& [name, count] : tally) summary += " " + name + "=" + std::to_string(count);
  return summary;
}

}  // namespace

void add_stress_tests(std::map<std::string, TestBody>& registry) {
  registry["stress_mix"] = test_stress_mix;
}
