#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "probe.h"
#include "tests.h"

namespace {

constexpr uint64_t kRingBase = 0x0010000000ull;
constexpr uint32_t kRingSize = 64 * 1024;
constexpr uint64_t kPromptBase = 0x0100000000ull;
constexpr uint64_t kDelayedBase = 0x0120000000ull;
constexpr uint64_t kFrameStep = 0x0040000000ull;
constexpr int64_t kNs = kLsbPerNs;
constexpr int64_t kUs = 1000 * kNs;
constexpr int64_t kFullSkew = 1900 * kNs;
constexpr uint32_t kAllLinks = 0xFFFFFFFFu;

uint32_t local_index(int ring, int offset) { return static_cast<uint32_t>(ring << 4 | offset); }

uint32_t spread_mask(int links) {
  uint32_t mask = 0;
  for (int i = 0; i < links; i++) mask |= 1u << (i * 32 / links);
  return mask;
}

// both list-mode kinds with the full radial range
fc::Bank list_bank(unsigned policy = fc::kTakeAll) {
  fc::Bank bank;
  bank.control = 0x300 | policy;
  bank.radial = 256;
  return bank;
}

// list mode and histogram, 16 TOF bins of 25 LSB, buffers of the given frame
fc::Bank hist_bank(unsigned frame, unsigned policy = fc::kTakeAll) {
  fc::Bank bank;
  bank.control = 0xF00 | policy;
  bank.tof_bins = 16;
  bank.tof_half = 200;
  bank.tof_recip = 65536 / 25;
  bank.hist_prompt_base = kPromptBase + frame * kFrameStep;
  bank.hist_delayed_base = kDelayedBase + frame * kFrameStep;
  bank.stride_radial = 16;
  bank.stride_view = 256 * 16;
  bank.stride_plane = 256 * 256 * 16;
  return bank;
}

std::vector<Source> phantom() {
  Source point;
  point.x0 = 4;
  point.y0 = -6;
  point.z0 = 2;
  point.weight = 2;
  Source line;
  line.line = true;
  line.x0 = -12;
  line.y0 = 9;
  line.z0 = -5;
  line.x1 = 14;
  line.y1 = -8;
  line.z1 = 5;
  return {point, line};
}

ScanConfig scan_config(double rate, double duration_us, uint32_t mask) {
  ScanConfig config;
  config.rate_mcps = rate;
  config.duration_us = duration_us;
  config.sources = phantom();
  config.link_mask = mask;
  return config;
}

void sort_by_raw(std::vector<ScanSingle>& singles) {
  std::stable_sort(singles.begin(), singles.end(), [](const ScanSingle& a, const ScanSingle& b) {
    return a.raw_time < b.raw_time;
  });
}

void shift_times(std::vector<ScanSingle>& singles, int64_t offset) {
  for (auto& single : singles) {
    single.raw_time += offset;
    single.true_time += offset;
  }
}

// keeps the crafted singles near each switch time free of background
void clear_around(std::vector<ScanSingle>& singles, const std::vector<int64_t>& times,
                  int64_t half) {
  singles.erase(std::remove_if(singles.begin(), singles.end(),
                               [&](const ScanSingle& single) {
                                 for (int64_t time : times) {
                                   if (std::llabs(single.raw_time - time) < half) return true;
                                 }
                                 return false;
                               }),
                singles.end());
}

void set_time(Bench& bench, int64_t module_time) {
  bench.h.time_base = module_time - cycles_to_lsb(static_cast<int64_t>(bench.h.cycle));
}

void configure(Bench& bench, const fc::Bank& bank, const std::vector<ScanSingle>& singles,
               uint32_t skew = 128000) {
  probe_log().clear();
  bench.set_globals(skew, 64, 43);
  bench.write_active_bank(bank);
  bench.load_table(singles);
  bench.setup_ring(kRingBase, kRingSize);
  bench.apb.write(regs::kIrqEnable, 0xFF);
}

// a single whose raw time and raw energy are given directly
ScanSingle direct_single(int link, uint32_t local, int64_t raw_time, uint32_t energy = 2044) {
  ScanSingle single;
  single.link = link;
  single.local = local;
  single.raw_time = raw_time;
  single.true_time = raw_time;
  single.energy = energy;
  return single;
}

uint64_t calibration_word(int time_offset, int energy_offset = 0, uint32_t lower = 1700,
                          uint32_t upper = 2600) {
  CalibrationEntry entry;
  entry.time_offset = time_offset;
  entry.energy_offset = energy_offset;
  entry.lower = lower;
  entry.upper = upper;
  return entry.encode();
}

void write_table(Bench& bench, bool active,
                 const std::vector<std::pair<uint32_t, uint64_t>>& entries) {
  auto sorted = entries;
  std::sort(sorted.begin(), sorted.end());
  bench.apb.load_table(active, sorted);
  for (const auto& [crystal, entry] : sorted) {
    bench.model->set_table(active ? fc::kActive : fc::kShadow, crystal, entry);
  }
}

// the same crystals with moved time offsets and energy scale
std::vector<std::pair<uint32_t, uint64_t>> moved_table(Bench& bench,
                                                       const std::vector<ScanSingle>& singles,
                                                       int offset_shift, int energy_shift) {
  std::vector<std::pair<uint32_t, uint64_t>> entries;
  for (const auto& [crystal, word] : bench.generator.table_for(singles)) {
    (void)word;
    CalibrationEntry moved = bench.generator.calibration(crystal);
    moved.time_offset = std::clamp(moved.time_offset + offset_shift, -256, 255);
    moved.energy_offset = std::clamp(moved.energy_offset + energy_shift, -512, 511);
    moved.lower = 1650;
    entries.push_back({crystal, moved.encode()});
  }
  return entries;
}

// the inactive table is loaded before the links start, because a full load takes tens of
// microseconds of APB time
void preload_inactive(Bench& bench, const std::vector<std::pair<uint32_t, uint64_t>>& entries) {
  if (bench.link_mask) fail("inactive table loaded after the links started");
  write_table(bench, false, entries);
}

// an APB access that fails the test when pready stays low, instead of waiting for the watchdog.
// The cycles of its access phase with pready low are returned in waited.
ApbResult bounded_transfer(Bench& bench, bool write, uint16_t addr, uint32_t data,
                           unsigned limit = 64, unsigned* waited_cycles = nullptr) {
  Harness& h = bench.h;
  h.apb_sel = true;
  h.apb_enable = false;
  h.apb_write = write;
  h.apb_addr = addr;
  h.apb_wdata = write ? data : 0;
  h.apb_strb = write ? 0xF : 0;
  h.step();
  h.apb_enable = true;
  unsigned waited = 0;
  for (h.step(); !h.apb_done; h.step()) {
    if (++waited > limit) {
      char text[120];
      std::snprintf(
          text, sizeof text, "APB %s of 0x%04x got no pready for %u cycles, from cycle %llu",
          write ? "write" : "read", addr, limit, static_cast<unsigned long long>(h.cycle - waited));
      fail(text);
    }
  }
  h.apb_sel = false;
  h.apb_enable = false;
  bench.apb.transfers++;
  if (waited_cycles) *waited_cycles = waited;
  return ApbResult{h.apb_rdata, h.apb_error};
}

uint32_t read_status(Bench& bench) {
  ApbResult result = bounded_transfer(bench, false, regs::kStatus, 0);
  if (result.error) fail("pslverr on a STATUS read");
  return result.data;
}

uint64_t read_cut(Bench& bench) {
  return bench.apb.read(regs::kCutTimeLo) |
         (static_cast<uint64_t>(bench.apb.read(regs::kCutTimeHi) & 0xFFFF) << 32);
}

bool busy(Bench& bench) { return read_status(bench) & regs::kStatusBusy; }

void check_irq(Bench& bench, unsigned bit, bool expected, const char* what) {
  uint32_t raw = bench.apb.read(regs::kIrqRaw);
  if (((raw >> bit) & 1) != (expected ? 1u : 0u)) {
    fail(std::string(what) + (expected ? " interrupt not raised" : " interrupt raised"));
  }
}

// switches armed in turn, each as soon as the one before is done

struct PlannedSwitch {
  int64_t time = 0;  // unwrapped T, or 0 for the arming time plus lead
  int64_t lead = 600 * kNs;
  uint32_t flags = 0;
  unsigned number = 0;
  fc::Bank bank;

  // filled in while running
  uint64_t armed_cycle = 0;
  uint64_t done_cycle = 0;
  int64_t armed_time = 0;
};

struct SwitchRun {
  uint64_t poll_cycles = 32;
  std::function<void(Bench&)> on_poll;
  std::function<void(Bench&, size_t)> on_done;
  size_t refused_arms = 0;
};

void arm_planned(Bench& bench, PlannedSwitch& plan, const fc::Bank& current) {
  bench.shadow_bank = current;
  bench.write_shadow_bank(plan.bank);
  if (plan.time == 0) plan.time = bench.h.now_time() + plan.lead;
  plan.armed_cycle = bench.h.cycle;
  plan.armed_time = bench.h.now_time();
  bench.arm_switch(static_cast<uint64_t>(plan.time) & kTimeMask, plan.flags, plan.number);
}

// arming again, a shadow write and a table write while busy are all refused
void probe_refusals(Bench& bench, SwitchRun& run, const PlannedSwitch& plan) {
  auto& apb = bench.apb;
  uint32_t status = read_status(bench);
  if (!(status & regs::kStatusBusy)) fail("STATUS busy not set right after arming");
  if (apb.transfer(true, regs::kSwitchArm, regs::kArmGate | regs::kArmNewFrame).error) {
    run.refused_arms++;
  } else {
    fail("arming while busy was accepted");
  }
  if (!apb.transfer(true, regs::kShadowBank + regs::kBankWindow, plan.bank.window ^ 0x40).error) {
    fail("shadow bank write while busy was accepted");
  }
  if (!apb.transfer(true, regs::kShadowBank + regs::kBankFov + 4 * 5, 0x1234).error) {
    fail("shadow FOV write while busy was accepted");
  }
  apb.write(regs::kTableAddr, 31 * 1024 + 1000);
  if (!apb.transfer(true, regs::kTableDataHi, 0xDEAD).error) {
    fail("inactive table write while busy was accepted");
  }
  // the switch may fire meanwhile, which moves the armed, epoch and table bits
  uint32_t moving = regs::kStatusArmed | regs::kStatusEpoch | regs::kStatusTableBank;
  if ((read_status(bench) ^ status) & ~moving) fail("a refused access changed STATUS");
}

void run_switches(Bench& bench, std::vector<PlannedSwitch>& plans, SwitchRun& run) {
  fc::Bank current = bench.active_bank;
  size_t next = 0;
  bool waiting_done = false;
  uint64_t next_poll = 0;
  auto pending = [&bench]() {
    for (const auto& link : bench.h.links) {
      if (link.running && !link.queue.empty()) return true;
    }
    return false;
  };

  while (next < plans.size() || waiting_done || pending()) {
    bench.run(8);
    if (bench.h.cycle < next_poll) continue;
    next_poll = bench.h.cycle + run.poll_cycles;
    if (run.on_poll) run.on_poll(bench);

    if (waiting_done) {
      if (busy(bench)) {
        // every link has passed T by S plus 20 us
        const PlannedSwitch& plan = plans[next - 1];
        if (bench.h.now_time() > plan.time + bench.max_skew() + 20 * kUs) {
          char text[160];
          std::snprintf(text, sizeof text,
                        "switch %zu not done 20 us after every link passed its T (STATUS 0x%x, "
                        "IRQ_RAW 0x%x, %zu records read)",
                        next - 1, bench.apb.read(regs::kStatus), bench.apb.read(regs::kIrqRaw),
                        bench.reader.records.size());
          fail(text);
        }
        continue;
      }
      plans[next - 1].done_cycle = bench.h.cycle;
      if (run.on_done) run.on_done(bench, next - 1);
      current = plans[next - 1].bank;
      waiting_done = false;

      // the new active bank is copied into the shadow once the switch is done
      uint32_t shadow = bench.apb.read(regs::kShadowBank + regs::kBankWindow);
      uint32_t active = bench.apb.read(regs::kActiveBank + regs::kBankWindow);
      if (shadow != current.window || active != current.window) {
        fail("after switch " + std::to_string(next - 1) + " the windows read " +
             std::to_string(active) + " active and " + std::to_string(shadow) +
             " shadow, expected " + std::to_string(current.window));
      }
      if (bench.apb.read(regs::kShadowBank + regs::kBankFov + 4 * 5) != current.fov[5]) {
        fail("shadow FOV row after switch " + std::to_string(next - 1) + " is not the copy");
      }
      continue;
    }
    if (next == plans.size()) continue;

    PlannedSwitch& plan = plans[next];
    if (plan.time != 0) {
      // arm about 1 us before the slowest link reaches T, and fail when the previous switch
      // held it back
      if (bench.h.now_time() < plan.time - 1 * kUs - bench.max_skew()) continue;
      if (bench.h.now_time() > plan.time - 150 * kNs) {
        fail("switch " + std::to_string(next) + " armed too late, the one before was still busy");
      }
    }
    arm_planned(bench, plan, current);
    probe_refusals(bench, run, plan);
    next++;
    waiting_done = true;
  }
}

// the calibrated stream seen by the probe against the model, single by single

struct EpochCheck {
  size_t singles = 0;
  size_t tokens = 0;
  bool probed = false;
};

EpochCheck check_epochs(Bench& bench, bool required) {
  EpochCheck result;
  const ProbeLog& log = probe_log();
  if (log.cal.empty() || log.merged.empty()) {
    if (required) fail("probe log is empty, so fc_probe is not bound into fc_cdu");
    return result;
  }
  result.probed = true;
  const fc::Model& model = *bench.model;
  const auto& singles = model.singles();

  // merge output in raw-time order, one entry per merged single
  for (size_t i = 1; i < log.merged.size(); i++) {
    uint64_t step = (log.merged[i].raw_time - log.merged[i - 1].raw_time) & kTimeMask;
    if (step >> 47) {
      char text[120];
      std::snprintf(text, sizeof text,
                    "merge output out of order at %zu: 0x%012llx after 0x%012llx", i,
                    static_cast<unsigned long long>(log.merged[i].raw_time),
                    static_cast<unsigned long long>(log.merged[i - 1].raw_time));
      fail(text);
    }
  }
  if (log.merged.size() != model.merge_order().size()) {
    fail("probe saw " + std::to_string(log.merged.size()) + " merged singles, the model " +
         std::to_string(model.merge_order().size()));
  }

  std::multimap<std::pair<uint32_t, uint64_t>, size_t> by_key;
  for (size_t index : model.merge_order()) {
    by_key.insert({{singles[index].crystal, singles[index].cal_time}, index});
  }
  std::vector<bool> seen(singles.size(), false);
  for (const ProbeCal& item : log.cal) {
    if (item.token) {
      result.tokens++;
      continue;
    }
    auto range = by_key.equal_range({item.crystal, item.cal_time & kTimeMask});
    auto found = range.first;
    while (found != range.second && seen[found->second]) ++found;
    char text[200];
    if (found == range.second) {
      std::snprintf(text, sizeof text,
                    "calibrated single crystal %u time 0x%012llx epoch %u matches no single of "
                    "the model",
                    item.crystal, static_cast<unsigned long long>(item.cal_time), item.epoch);
      fail(text);
    }
    const fc::Single& single = singles[found->second];
    seen[found->second] = true;
    result.singles++;
    if (single.epoch_ambiguous) continue;
    if ((item.epoch & 1) != (single.epoch & 1)) {
      std::snprintf(text, sizeof text,
                    "crystal %u raw time 0x%012llx calibrated with epoch tag %u, its raw time "
                    "selects epoch %u",
                    single.crystal, static_cast<unsigned long long>(single.raw_time), item.epoch,
                    single.epoch);
      fail(text);
    }
    if (item.energy != single.cal_energy) {
      std::snprintf(text, sizeof text, "crystal %u calibrated energy %u, expected %u",
                    single.crystal, item.energy, single.cal_energy);
      fail(text);
    }
  }
  for (size_t index : model.merge_order()) {
    if (singles[index].fate == fc::Fate::kKept && !seen[index]) {
      fail("model single of crystal " + std::to_string(singles[index].crystal) +
           " never left calibration");
    }
  }
  size_t fired = 0;
  for (const auto& sw : model.switches()) fired += sw.fired;
  if (result.tokens != fired) {
    fail("probe saw " + std::to_string(result.tokens) + " switch tokens for " +
         std::to_string(fired) + " fired switches");
  }
  return result;
}

std::string finish(Bench& bench, const CheckOptions& options = CheckOptions(),
                   bool epochs_required = false) {
  bench.drain();
  bench.check(options);
  EpochCheck epochs = check_epochs(bench, epochs_required);
  std::string summary = bench.summary;
  if (epochs.probed) summary += " epoch-checked=" + std::to_string(epochs.singles);
  return summary;
}

void require_fired(Bench& bench, bool late = false) {
  for (const auto& sw : bench.model->switches()) {
    if (!sw.fired) fail("a switch never fired in the model, so the stimulus is too short");
    if (sw.late != late)
      fail(late ? "switch was not late in the model" : "switch was late in the model");
  }
}

// index of the event record of two crystals in the ring, or -1
long record_of(const Bench& bench, unsigned crystal_a, unsigned crystal_b) {
  for (size_t i = 0; i < bench.actual_records.size(); i++) {
    fc::DecodedRecord record = fc::decode_record(bench.actual_records[i]);
    if (record.kind >= fc::kRecFrame) continue;
    if ((record.crystal_a == crystal_a && record.crystal_b == crystal_b) ||
        (record.crystal_a == crystal_b && record.crystal_b == crystal_a)) {
      return static_cast<long>(i);
    }
  }
  return -1;
}

std::vector<long> marker_positions_of(const std::vector<RingRecord>& records) {
  std::vector<long> positions;
  for (size_t i = 0; i < records.size(); i++) {
    if (!records[i].write_error && fc::decode_record(records[i].data).kind >= fc::kRecFrame) {
      positions.push_back(static_cast<long>(i));
    }
  }
  return positions;
}

std::vector<long> marker_positions(const Bench& bench) {
  std::vector<long> positions;
  for (size_t i = 0; i < bench.actual_records.size(); i++) {
    if (fc::decode_record(bench.actual_records[i]).kind >= fc::kRecFrame) {
      positions.push_back(static_cast<long>(i));
    }
  }
  return positions;
}

// T between the two singles of a pair

struct SplitCase {
  unsigned new_window;
  int first_link;
  int64_t first_raw;  // from T
  int first_offset;
  int64_t second_raw;
  int second_offset;
  bool pair;       // prompt pair expected
  bool new_epoch;  // of the opener
};

std::string pair_split(const TestArgs& args, uint32_t flags) {
  Bench bench(args.seed, 32);
  bench.generator.realistic_calibration = false;
  bench.start();
  const bool swap = flags & regs::kArmTableSwap;
  const bool frame = flags & regs::kArmNewFrame;

  // the epochs alternate between W = 4 ns and W = 1 ns, so the window of the wrong epoch
  // would change the outcome of every case
  const SplitCase cases[] = {
      {64, 0, -40, 0, 40, 0, true, false},        // old opener, only its own W covers 80 LSB
      {256, 16, -40, 0, 40, 0, false, false},     // old W of 1 ns leaves them apart
      {64, 0, -40, 100, 40, -100, false, true},   // new opener calibrated first, new W too small
      {256, 16, -40, 100, 40, -100, true, true},  // new opener calibrated first, new W covers
      {64, 0, -15, 0, 15, 0, true, false},        // inside both windows
      {256, 16, -40, 60, 40, 0, true, false},     // old opener calibrated after T
      {64, 0, -1, 100, 0, -100, false, true},     // one LSB apart in raw time, swapped
      {256, 16, -1, -30, 0, 0, true, false},      // one LSB apart, old opener and new member
  };
  const int count = static_cast<int>(sizeof cases / sizeof cases[0]);

  // with a frame switch every epoch counts into buffers of its own
  auto epoch_bank = [frame](unsigned epoch) {
    fc::Bank bank = frame ? hist_bank(epoch) : list_bank();
    bank.radial = 256;
    return bank;
  };
  auto background = bench.generator.generate(scan_config(30, 4.0 * (count + 1), kAllLinks), 0);
  fc::Bank first = epoch_bank(0);
  first.window = 256;
  configure(bench, first, background);
  if (swap) preload_inactive(bench, bench.generator.table_for(background));
  bench.set_skews(800 * kNs);
  set_time(bench, 0x00004D2C00000000LL + static_cast<int64_t>(args.seed) * kUs);
  // the table is written before the links start, which takes about 1 us
  int64_t start = bench.scan_start(2500);
  shift_times(background, start);

  // with table swaps, case k calibrates its old single from bank k % 2 and its new single from
  // the other, and each bank holds a wrong offset for the single that must not use it
  std::vector<PlannedSwitch> plans;
  std::vector<int64_t> times;
  std::vector<ScanSingle> crafted;
  std::vector<std::pair<uint32_t, uint64_t>> entries[2];
  for (int k = 0; k < count; k++) {
    const SplitCase& c = cases[k];
    int64_t time = start + (k + 1) * 4 * kUs;
    times.push_back(time);
    int second_link = (c.first_link + 16) % 32;
    uint32_t first_local = local_index(10 + k, 3);
    uint32_t second_local = local_index(20 + 2 * k, 9);
    crafted.push_back(direct_single(c.first_link, first_local, time + c.first_raw));
    crafted.push_back(direct_single(second_link, second_local, time + c.second_raw));
    uint32_t first_crystal = crafted[crafted.size() - 2].crystal();
    uint32_t second_crystal = crafted.back().crystal();
    int old_bank = swap ? k % 2 : 0;
    int new_bank = swap ? 1 - old_bank : 0;
    entries[old_bank].push_back({first_crystal, calibration_word(c.first_offset)});
    entries[new_bank].push_back({second_crystal, calibration_word(c.second_offset)});
    if (swap) {
      entries[new_bank].push_back({first_crystal, calibration_word(c.first_offset + 90)});
      entries[old_bank].push_back({second_crystal, calibration_word(c.second_offset - 90)});
    }

    PlannedSwitch plan;
    plan.time = time;
    plan.flags = flags;
    plan.number = 0x100 + k;
    plan.bank = epoch_bank(static_cast<unsigned>(k + 1));
    plan.bank.window = c.new_window;
    plan.bank.tof_bins = 4 + k;
    plan.bank.tof_half = 300;
    plan.bank.tof_recip = 65536 / 50;
    plans.push_back(plan);
  }
  clear_around(background, times, 60 * kNs);
  write_table(bench, true, entries[0]);
  if (swap) preload_inactive(bench, entries[1]);
  bench.set_link_enable(kAllLinks);

  std::vector<ScanSingle> singles = background;
  singles.insert(singles.end(), crafted.begin(), crafted.end());
  sort_by_raw(singles);
  bench.queue(singles);

  SwitchRun run;
  run_switches(bench, plans, run);
  CheckOptions options;
  options.latency_target = !frame;
  std::string summary = finish(bench, options);
  require_fired(bench);

  // each crafted pair against the case, then against its marker in the ring
  std::vector<long> markers = marker_positions(bench);
  const bool marked = flags & (regs::kArmGate | regs::kArmNewFrame);
  if (markers.size() != (marked ? static_cast<size_t>(count) : 0)) {
    fail("expected " + std::string(marked ? "one marker per switch" : "no marker"));
  }
  for (int k = 0; k < count; k++) {
    const SplitCase& c = cases[k];
    unsigned a = crafted[2 * k].crystal(), b = crafted[2 * k + 1].crystal();
    bool expected_pair = false;
    unsigned expected_epoch = 0;
    for (const auto& event : bench.model->events()) {
      if (event.delayed || event.reject != fc::Reject::kNone) continue;
      if ((event.crystal_a == a && event.crystal_b == b) ||
          (event.crystal_a == b && event.crystal_b == a)) {
        expected_pair = true;
        expected_epoch = event.epoch;
      }
    }
    if (expected_pair != c.pair ||
        (expected_pair && expected_epoch != static_cast<unsigned>(k + c.new_epoch))) {
      fail("case " + std::to_string(k) + " is not the outcome the test was built for");
    }
    long position = record_of(bench, a, b);
    if (expected_pair != (position >= 0)) {
      fail("case " + std::to_string(k) + (expected_pair ? ": pair missing" : ": pair present"));
    }
    if (marked && expected_pair && c.new_epoch != (position > markers[k])) {
      fail("case " + std::to_string(k) + ": pair on the wrong side of its marker");
    }
  }
  if (frame) check_irq(bench, regs::kIrqFrameDone, true, "frame done");
  uint32_t status = read_status(bench);
  bool table_bank = status & regs::kStatusTableBank;
  if (table_bank != (swap && count % 2 == 1)) fail("STATUS table bank after the swaps");
  return summary + " switches=" + std::to_string(count) +
         " refused=" + std::to_string(run.refused_arms);
}

std::string test_pair_split(const TestArgs& args) { return pair_split(args, regs::kArmGate); }

std::string test_pair_split_swap(const TestArgs& args) {
  return pair_split(args, regs::kArmTableSwap);
}

std::string test_pair_split_frame(const TestArgs& args) {
  return pair_split(args, regs::kArmNewFrame);
}

// a switch while only heartbeats flow

std::string test_idle(const TestArgs& args) {
  Bench bench(args.seed, 16);
  bench.start();
  uint32_t mask = spread_mask(16);
  auto singles = bench.generator.generate(scan_config(60, 16, mask), 0);
  fc::Bank old_bank = hist_bank(0);
  configure(bench, old_bank, singles);
  bench.set_skews(1200 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);

  // no single from 4 us to 12 us, T in the middle
  int64_t gap_from = start + 4 * kUs, gap_to = start + 12 * kUs;
  int64_t time = start + 7 * kUs;
  singles.erase(std::remove_if(singles.begin(), singles.end(),
                               [&](const ScanSingle& s) {
                                 return s.raw_time >= gap_from && s.raw_time < gap_to;
                               }),
                singles.end());
  bench.queue(singles);

  std::vector<PlannedSwitch> plans(1);
  plans[0].time = time;
  plans[0].flags = regs::kArmNewFrame | regs::kArmGate;
  plans[0].number = 77;
  plans[0].bank = hist_bank(1, fc::kHighestEnergy);
  plans[0].bank.window = 320;
  SwitchRun run;
  run_switches(bench, plans, run);

  // done on heartbeats alone, before the first single after the gap can reach a link
  int64_t done_time =
      plans[0].armed_time +
      cycles_to_lsb(static_cast<int64_t>(plans[0].done_cycle - plans[0].armed_cycle));
  if (done_time >= gap_to) {
    fail("idle switch was done only at " + std::to_string((done_time - time) / kNs) +
         " ns after T, once singles resumed");
  }
  std::string summary = finish(bench);
  require_fired(bench);
  check_irq(bench, regs::kIrqSwitchDone, true, "switch done");
  check_irq(bench, regs::kIrqFrameDone, true, "frame done");
  if (read_cut(bench) != (static_cast<uint64_t>(time) & kTimeMask)) fail("CUT_TIME is not T");
  char text[64];
  std::snprintf(text, sizeof text, " done %.0f ns after T",
                static_cast<double>(done_time - time) / kNs);
  return summary + text;
}

// switches back to back, each armed once the one before is done

std::string test_back_to_back(const TestArgs& args) {
  Bench bench(args.seed, 32);
  bench.start();
  auto singles = bench.generator.generate(scan_config(120, 30, kAllLinks), 0);
  configure(bench, hist_bank(0), singles);

  // the second swap returns to the first table, because swaps do not copy tables
  preload_inactive(bench, moved_table(bench, singles, -20, 8));
  bench.set_skews(1000 * kNs);
  bench.set_link_enable(kAllLinks);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  std::vector<PlannedSwitch> plans;
  const uint32_t flag_sets[] = {regs::kArmGate,
                                regs::kArmNewFrame,
                                regs::kArmTableSwap | regs::kArmGate,
                                regs::kArmNewFrame | regs::kArmGate,
                                0,
                                regs::kArmTableSwap};
  unsigned frame = 0;
  for (int k = 0; k < 6; k++) {
    PlannedSwitch plan;
    plan.lead = (500 + 150 * k) * kNs;
    plan.flags = flag_sets[k];
    plan.number = 0xF00 + 17 * k;
    if (plan.flags & regs::kArmNewFrame) frame++;
    plan.bank = hist_bank(frame, static_cast<unsigned>(k % 3));
    plan.bank.window = static_cast<uint32_t>(128 + 64 * ((k * 5) % 6));
    plan.bank.delay = static_cast<uint32_t>(3200 + 1600 * k);
    plans.push_back(plan);
  }
  // the first arm waits 1 us into the scan
  while (bench.h.now_time() < start + 1 * kUs) bench.run(16);
  SwitchRun run;
  run_switches(bench, plans, run);

  CheckOptions options;
  options.latency_target = false;
  std::string summary = finish(bench, options);
  require_fired(bench);
  if (run.refused_arms != plans.size()) fail("not every arm while busy was refused");
  double longest = 0;
  for (size_t k = 0; k < plans.size(); k++) {
    longest = std::max(
        longest, cycles_to_ns(static_cast<double>(plans[k].done_cycle - plans[k].armed_cycle)));
  }
  char text[64];
  std::snprintf(text, sizeof text, " switches=6 longest arm-to-done %.0f ns", longest);
  return summary + text;
}

// one switch of a kind on a moderate scan

std::string one_switch(const TestArgs& args, uint32_t flags, const fc::Bank& old_bank,
                       const fc::Bank& new_bank, bool swap_table, unsigned number) {
  int links = args.links ? args.links : 32;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = bench.generator.generate(scan_config(150, 12, mask), 0);
  configure(bench, old_bank, singles);
  if (swap_table) preload_inactive(bench, moved_table(bench, singles, -40, 16));
  bench.set_skews(kFullSkew);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  std::vector<PlannedSwitch> plans(1);
  plans[0].time = start + 5 * kUs;
  plans[0].flags = flags;
  plans[0].number = number;
  plans[0].bank = new_bank;
  SwitchRun run;
  run_switches(bench, plans, run);
  CheckOptions options;
  options.latency_target = !((old_bank.control | new_bank.control) & 0xC00);
  std::string summary = finish(bench, options);
  require_fired(bench);

  // status bits, markers and interrupts of this kind of switch
  uint32_t status = bench.apb.read(regs::kStatus);
  if (!(status & regs::kStatusEpoch)) fail("STATUS epoch did not move");
  if (((status & regs::kStatusTableBank) != 0) != swap_table) fail("STATUS table bank");
  std::vector<long> markers = marker_positions(bench);
  size_t expected_markers = ((flags & regs::kArmNewFrame) != 0) + ((flags & regs::kArmGate) != 0);
  if (markers.size() != expected_markers) fail("marker count");
  for (size_t i = 0; i < markers.size(); i++) {
    fc::DecodedRecord marker = fc::decode_record(bench.actual_records[markers[i]]);
    if (marker.number != number ||
        marker.cut_time != (static_cast<uint64_t>(plans[0].time) & kTimeMask)) {
      fail("marker number or cut time");
    }
  }
  check_irq(bench, regs::kIrqSwitchDone, true, "switch done");
  check_irq(bench, regs::kIrqFrameDone, (flags & regs::kArmNewFrame) != 0, "frame done");
  return summary;
}

std::string test_table_only(const TestArgs& args) {
  fc::Bank bank = list_bank();
  return one_switch(args, regs::kArmTableSwap, bank, bank, true, 5);
}

std::string test_gate(const TestArgs& args) {
  fc::Bank old_bank = hist_bank(0);
  fc::Bank new_bank = hist_bank(0);
  new_bank.tof_bins = 8;
  new_bank.tof_recip = 65536 / 50;
  new_bank.control = 0xB00;
  return one_switch(args, regs::kArmGate, old_bank, new_bank, false, 0xABC);
}

std::string test_frame(const TestArgs& args) {
  fc::Bank new_bank = hist_bank(1);
  new_bank.window = 192;
  return one_switch(args, regs::kArmTableSwap | regs::kArmNewFrame, hist_bank(0), new_bank, true,
                    0x321);
}

// a frame switch that fires while the write channel holds the pipeline back

std::string test_stalled(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = bench.generator.generate(scan_config(150, 14, mask), 0);
  fc::Bank old_bank = hist_bank(0);
  fc::Bank new_bank = hist_bank(1);
  new_bank.window = 192;
  configure(bench, old_bank, singles);
  preload_inactive(bench, moved_table(bench, singles, -40, 16));
  bench.set_skews(kFullSkew);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  std::vector<PlannedSwitch> plans(1);
  plans[0].time = start + 5 * kUs;
  plans[0].flags = regs::kArmTableSwap | regs::kArmNewFrame;
  plans[0].number = 0x2C4;
  plans[0].bank = new_bank;

  // the merge reaches T about one skew after the links send it. At 150 Mcps a stall backs up to
  // calibration in about 1 us, so it starts 800 ns ahead and the queues behind calibration are
  // nearly full when the switch fires.
  auto& memory = bench.h.memory;
  const double aw_rate = memory.aw_ready_rate, w_rate = memory.w_ready_rate;
  const int64_t stall_from = plans[0].time + bench.max_skew() - 800 * kNs;
  const int64_t stall_to = plans[0].time + bench.max_skew() + 3 * kUs;
  bool stalled = false, released = false;
  bool fired_in_stall = false;
  int64_t fired_time = 0;
  bench.h.watchdog_limit = 200000;
  SwitchRun run;
  run.poll_cycles = 16;
  run.on_poll = [&](Bench& b) {
    int64_t now = b.h.now_time();
    if (!stalled && now >= stall_from) {
      stalled = true;
      memory.aw_ready_rate = 0;
      memory.w_ready_rate = 0;
    }
    bool fired = plans[0].armed_cycle && !(read_status(b) & regs::kStatusArmed);
    if (fired && !fired_time) {
      fired_time = now;
      fired_in_stall = stalled && !released;
    }
    if (stalled && !released && now >= stall_to) {
      released = true;
      memory.aw_ready_rate = aw_rate;
      memory.w_ready_rate = w_rate;
    }
  };
  run_switches(bench, plans, run);
  if (!released) fail("the scan ended before the stall was released");
  if (!fired_in_stall) {
    fail("the switch fired " + std::to_string((fired_time - stall_from) / kNs) +
         " ns after the stall began, outside it");
  }

  CheckOptions options;
  options.latency_target = false;
  std::string summary = finish(bench, options);
  require_fired(bench);

  uint32_t status = bench.apb.read(regs::kStatus);
  if (!(status & regs::kStatusEpoch)) fail("STATUS epoch did not move");
  if (!(status & regs::kStatusTableBank)) fail("STATUS table bank did not move");
  if (status & regs::kStatusBusy) fail("switch still busy after the scan");
  std::vector<long> markers = marker_positions(bench);
  if (markers.size() != 1) fail("expected one frame marker");
  fc::DecodedRecord marker = fc::decode_record(bench.actual_records[markers[0]]);
  if (marker.number != plans[0].number ||
      marker.cut_time != (static_cast<uint64_t>(plans[0].time) & kTimeMask)) {
    fail("marker number or cut time");
  }
  check_irq(bench, regs::kIrqSwitchDone, true, "switch done");
  check_irq(bench, regs::kIrqFrameDone, true, "frame done");
  return summary + " fired " + std::to_string((fired_time - stall_from) / kNs) +
         " ns into the stall";
}

// delay going up to 1 us and back down at high rate

std::string test_delay(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = bench.generator.generate(scan_config(300, 16, mask), 0);
  fc::Bank low = list_bank();
  low.delay = 6400;
  fc::Bank high = list_bank();
  high.delay = 64000;
  configure(bench, low, singles);
  bench.set_skews(kFullSkew);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  std::vector<PlannedSwitch> plans(2);
  plans[0].time = start + 4 * kUs;
  plans[0].flags = regs::kArmGate;
  plans[0].number = 1;
  plans[0].bank = high;
  plans[1].time = start + 10 * kUs;
  plans[1].flags = regs::kArmGate;
  plans[1].number = 2;
  plans[1].bank = low;
  SwitchRun run;
  run_switches(bench, plans, run);
  std::string summary = finish(bench);
  require_fired(bench);

  std::vector<size_t> delayed(3, 0);
  for (const auto& event : bench.model->events()) {
    if (event.delayed && event.reject == fc::Reject::kNone) delayed[event.epoch]++;
  }
  if (!delayed[0] || !delayed[1] || !delayed[2]) fail("an epoch has no delayed event");
  if (bench.last_global[regs::kCntHistoryLost]) fail("delayed history lost");
  return summary + " delayed per epoch " + std::to_string(delayed[0]) + "/" +
         std::to_string(delayed[1]) + "/" + std::to_string(delayed[2]);
}

// window, policy, FOV, span and TOF changed at two switches

std::string test_settings(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = bench.generator.generate(scan_config(180, 16, mask), 0);
  fc::Bank first = hist_bank(0, fc::kTakeAll);

  fc::Bank second = hist_bank(0, fc::kHighestEnergy);
  second.window = 448;
  second.tof_bins = 24;
  second.tof_half = 350;
  second.tof_recip = 65536 / 30;
  for (int r = 0; r < 32; r++) second.fov[r] = ~(0x00FF00FFu << (r % 8));
  for (int k = 0; k < fc::kSpanEntries; k++) {
    int difference = std::abs(k - 63);
    second.span[k] = fc::span_entry(difference <= 24, static_cast<unsigned>((difference + 3) / 7),
                                    difference % 3);
  }

  fc::Bank third = hist_bank(0, fc::kKillAll);
  third.window = 128;
  third.radial = 90;
  third.tof_bins = 0;
  third.control |= regs::kControlPileupReject;
  for (int r = 0; r < 32; r++) third.fov[r] = 0xF0F0F0F0u | (1u << r);

  configure(bench, first, singles);
  bench.set_skews(1500 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  std::vector<PlannedSwitch> plans(2);
  plans[0].time = start + 5 * kUs;
  plans[0].flags = regs::kArmGate;
  plans[0].number = 11;
  plans[0].bank = second;
  plans[1].time = start + 10 * kUs;
  plans[1].flags = regs::kArmGate;
  plans[1].number = 12;
  plans[1].bank = third;
  SwitchRun run;
  run_switches(bench, plans, run);
  CheckOptions options;
  options.latency_target = false;
  std::string summary = finish(bench, options);
  require_fired(bench);

  // every changed setting has to matter in its epoch
  std::vector<std::map<fc::Reject, size_t>> rejects(3);
  for (const auto& event : bench.model->events()) rejects[event.epoch][event.reject]++;
  if (!rejects[1][fc::Reject::kFov] || !rejects[1][fc::Reject::kSpan] ||
      rejects[0][fc::Reject::kFov]) {
    fail("FOV or span table of the second epoch rejected nothing");
  }
  if (!rejects[2][fc::Reject::kRadial] || !rejects[2][fc::Reject::kFov]) {
    fail("radial range or FOV of the third epoch rejected nothing");
  }
  return summary;
}

// new-epoch openers 1 ns apart that calibrate up to 4 ns before T, held until the old epoch closes

std::string test_hold_bound(const TestArgs& args) {
  Bench bench(args.seed, 32);
  bench.generator.realistic_calibration = false;
  bench.start();
  auto background = bench.generator.generate(scan_config(40, 14, kAllLinks), 0);
  fc::Bank old_bank = list_bank();
  old_bank.window = 512;
  fc::Bank new_bank = list_bank();
  new_bank.window = 64;
  new_bank.tof_bins = 12;
  new_bank.tof_half = 64;
  new_bank.tof_recip = 65536 / 12;
  configure(bench, old_bank, background);
  bench.set_skews(kFullSkew);
  set_time(bench, 0x0000A00000000000LL);
  // the table is written before the links start, which takes about 1 us
  int64_t start = bench.scan_start(2500);
  shift_times(background, start);
  int64_t time = start + 6 * kUs;
  clear_around(background, {time}, 80 * kNs);

  // 17 openers at T - 4 ns + i ns, each with a partner 0.5 ns later. Old singles calibrated
  // about 4 ns late join four of the groups, and one old pair sits 14 ns before T.
  std::vector<ScanSingle> crafted;
  std::vector<std::pair<uint32_t, uint64_t>> entries;
  auto add = [&](int link, uint32_t local, int64_t raw, int64_t cal) {
    crafted.push_back(direct_single(link, local, raw));
    entries.push_back({crafted.back().crystal(), calibration_word(static_cast<int>(cal - raw))});
  };
  for (int i = 0; i < 17; i++) {
    int64_t opener_cal = time - 4 * kNs + i * kNs;
    int64_t raw = time + i * 40;
    add(i % 16, local_index(2 + i, i % 16), raw, opener_cal);
    add(16 + (i * 5) % 16, local_index(40 + i / 2, (i * 3) % 16), raw + 20, opener_cal + 32);
    if (i % 2 == 1 && i < 8) {
      int64_t member_cal = opener_cal + 48;
      add(i + 8, local_index(30, i), member_cal - 250, member_cal);
    }
  }
  add(3, local_index(60, 1), time - 14 * kNs, time - 14 * kNs);
  add(19, local_index(61, 2), time - 14 * kNs + 100, time - 14 * kNs + 100);
  write_table(bench, true, entries);
  bench.set_link_enable(kAllLinks);

  std::vector<ScanSingle> singles = background;
  singles.insert(singles.end(), crafted.begin(), crafted.end());
  sort_by_raw(singles);
  bench.queue(singles);

  std::vector<PlannedSwitch> plans(1);
  plans[0].time = time;
  plans[0].flags = regs::kArmGate | regs::kArmNewFrame;
  plans[0].number = 17;
  plans[0].bank = new_bank;
  SwitchRun run;
  run_switches(bench, plans, run);
  std::string summary = finish(bench);
  require_fired(bench);

  // the model must see the groups the test was built for
  std::set<size_t> openers;
  for (const auto& event : bench.model->events()) {
    const fc::Single& opener = bench.model->singles()[event.opener];
    int64_t offset =
        static_cast<int64_t>(
            ((opener.cal_time - static_cast<uint64_t>(time)) + (uint64_t{1} << 47)) & kTimeMask) -
        (int64_t{1} << 47);
    if (!event.delayed && event.epoch == 1 && offset >= -4 * kNs && offset <= 12 * kNs) {
      openers.insert(event.opener);
    }
  }
  if (openers.size() < 17) {
    fail("only " + std::to_string(openers.size()) + " new-epoch groups in the hold span");
  }
  return summary + " new groups in the hold span=" + std::to_string(openers.size());
}

// armed with T already passed

std::string test_late(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = bench.generator.generate(scan_config(150, 14, mask), 0);
  configure(bench, hist_bank(0), singles);
  preload_inactive(bench, moved_table(bench, singles, 30, -10));
  fc::Bank next = hist_bank(1, fc::kHighestEnergy);
  next.window = 384;
  bench.write_shadow_bank(next);
  bench.set_skews(1000 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  // T is about 4 us behind the merge when the switch is armed
  while (bench.h.now_time() < start + bench.max_skew() + 6 * kUs) bench.run(16);
  uint64_t time = static_cast<uint64_t>(start + 2 * kUs) & kTimeMask;
  int64_t merged_near = bench.h.now_time() - bench.max_skew();
  bench.arm_switch(time, regs::kArmNewFrame | regs::kArmTableSwap | regs::kArmGate, 0x5A5);
  uint64_t armed_cycle = bench.h.cycle;
  while (bench.apb.read(regs::kStatus) & regs::kStatusArmed) {
    if (bench.h.cycle > armed_cycle + 400) fail("late switch did not fire at once");
  }
  uint32_t status = bench.apb.read(regs::kStatus);
  if (!(status & regs::kStatusLate)) fail("late switch not shown in STATUS");
  if (!(status & regs::kStatusBusy)) fail("late switch done before its token passed");
  check_irq(bench, regs::kIrqLateArm, true, "late arm");

  // the cut is at or after T and no later than the merge position at arming
  uint64_t cut = read_cut(bench);
  int64_t lead = static_cast<int64_t>((cut - time) & kTimeMask);
  int64_t beyond = static_cast<int64_t>(((cut - (static_cast<uint64_t>(merged_near) & kTimeMask)) +
                                         (uint64_t{1} << 47)) &
                                        kTimeMask) -
                   (int64_t{1} << 47);
  if (lead < 0 || lead > 8 * kUs || beyond > 400 * kNs) {
    fail("late cut time is " + std::to_string(lead / kNs) + " ns after T and " +
         std::to_string(beyond / kNs) + " ns past the merge position at arming");
  }
  CheckOptions options;
  options.require_clean_model = false;
  options.latency_target = false;
  bench.drain();

  // a single whose raw time equals a late cut may take either tag, so the tag the block gave it,
  // as the probe saw it, decides. An old tag is modelled by a cut one LSB later, and the markers
  // still carry the cut read from CUT_TIME.
  bool boundary_old = false;
  for (const auto& single : singles) {
    if ((static_cast<uint64_t>(single.raw_time) & kTimeMask) != cut) continue;
    for (const ProbeCal& item : probe_log().cal) {
      if (!item.token && item.crystal == single.crystal()) boundary_old |= item.epoch == 0;
    }
  }
  bench.model->set_late_cut(0, boundary_old ? (cut + 1) & kTimeMask : cut);
  bench.model->finish();
  const fc::Warnings& warnings = bench.model->warnings();
  if (warnings.epoch_ambiguous > 1 || warnings.late_ambiguous || warnings.unwritten_table_entries ||
      warnings.reorder_overflow_possible || warnings.history_near_limit) {
    fail("late stimulus outside what the model can predict");
  }
  options.records = !boundary_old;
  bench.check(options);
  if (boundary_old) {
    std::vector<fc::Record> expected = bench.model->records();
    for (fc::Record& record : expected) {
      if (record.kind < fc::kRecFrame) continue;
      fc::DecodedRecord marker = fc::decode_record(record.word);
      record.word = fc::encode_marker(record.kind, marker.late, marker.number, cut);
    }
    std::string report = fc::compare_records(expected, bench.actual_records);
    if (!report.empty()) fail("list mode with the single at the cut old: " + report.substr(0, 200));
  }
  EpochCheck epochs = check_epochs(bench, false);
  require_fired(bench, true);

  // no event of the old epoch after the marker
  std::vector<long> markers = marker_positions(bench);
  if (markers.size() != 2) fail("expected a frame and a gate marker");
  for (long m : markers) {
    fc::DecodedRecord marker = fc::decode_record(bench.actual_records[m]);
    if (!marker.late || marker.cut_time != cut) fail("marker does not carry the late cut");
  }
  std::multiset<uint64_t> old_words;
  for (const auto& record : bench.model->records()) {
    if (record.event >= 0 && bench.model->events()[record.event].epoch == 0)
      old_words.insert(record.word);
  }
  constexpr uint64_t kLap = uint64_t{1} << 61;
  for (size_t i = markers[0] + 1; i < bench.actual_records.size(); i++) {
    if (old_words.count(bench.actual_records[i] & ~kLap)) {
      fail("old-epoch event " + fc::record_string(bench.actual_records[i]) + " after the marker");
    }
  }
  std::string summary = bench.summary;
  if (epochs.probed) summary += " epoch-checked=" + std::to_string(epochs.singles);
  return summary + " cut " + std::to_string(lead / kNs) + " ns after T";
}

// a late arm at 340 Mcps with T just behind the singles entering calibration

std::string test_late_traffic(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = bench.generator.generate(scan_config(340, 10, mask), 0);
  configure(bench, list_bank(), singles);
  fc::Bank next = list_bank(fc::kHighestEnergy);
  next.window = 320;
  bench.write_shadow_bank(next);
  bench.set_skews(1000 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  while (bench.h.now_time() < start + bench.max_skew() + 4 * kUs) bench.run(16);
  int64_t merged_near = bench.h.now_time() - bench.max_skew();
  uint64_t time = static_cast<uint64_t>(merged_near - 400 * kNs) & kTimeMask;
  bench.arm_switch(time, regs::kArmGate, 0x1D3);
  uint64_t armed_cycle = bench.h.cycle;
  while (bench.apb.read(regs::kStatus) & regs::kStatusArmed) {
    if (bench.h.cycle > armed_cycle + 400) fail("late switch did not fire at once");
  }
  uint32_t status = bench.apb.read(regs::kStatus);
  if (!(status & regs::kStatusLate)) fail("late switch not shown in STATUS");
  check_irq(bench, regs::kIrqLateArm, true, "late arm");

  // the cut is at or after T and not far past the merge position at arming
  uint64_t cut = read_cut(bench);
  int64_t lead = static_cast<int64_t>((cut - time) & kTimeMask);
  int64_t beyond = static_cast<int64_t>(((cut - (static_cast<uint64_t>(merged_near) & kTimeMask)) +
                                         (uint64_t{1} << 47)) &
                                        kTimeMask) -
                   (int64_t{1} << 47);
  if (lead < 0 || lead > 2 * kUs || beyond > 400 * kNs) {
    fail("late cut time is " + std::to_string(lead / kNs) + " ns after T and " +
         std::to_string(beyond / kNs) + " ns past the merge position at arming");
  }
  CheckOptions options;
  options.require_clean_model = false;
  options.latency_target = false;
  bench.drain();

  // a single at exactly the cut takes the tag the probe saw, as in switch_late
  bool boundary_old = false;
  for (const auto& single : singles) {
    if ((static_cast<uint64_t>(single.raw_time) & kTimeMask) != cut) continue;
    for (const ProbeCal& item : probe_log().cal) {
      if (!item.token && item.crystal == single.crystal()) boundary_old |= item.epoch == 0;
    }
  }
  bench.model->set_late_cut(0, boundary_old ? (cut + 1) & kTimeMask : cut);
  bench.model->finish();
  const fc::Warnings& warnings = bench.model->warnings();
  if (warnings.epoch_ambiguous > 1 || warnings.late_ambiguous || warnings.unwritten_table_entries ||
      warnings.reorder_overflow_possible || warnings.history_near_limit) {
    fail("late stimulus outside what the model can predict");
  }
  options.records = !boundary_old;
  bench.check(options);
  if (boundary_old) {
    std::vector<fc::Record> expected = bench.model->records();
    for (fc::Record& record : expected) {
      if (record.kind < fc::kRecFrame) continue;
      fc::DecodedRecord marker = fc::decode_record(record.word);
      record.word = fc::encode_marker(record.kind, marker.late, marker.number, cut);
    }
    std::string report = fc::compare_records(expected, bench.actual_records);
    if (!report.empty()) fail("list mode with the single at the cut old: " + report.substr(0, 200));
  }
  EpochCheck epochs = check_epochs(bench, false);
  require_fired(bench, true);

  // old-tag singles lie at or below the cut and new-tag singles at or above it
  for (const auto& single : bench.model->singles()) {
    if (single.fate != fc::Fate::kKept) continue;
    int64_t offset = static_cast<int64_t>(((single.raw_time - cut) + (uint64_t{1} << 47)) &
                                          kTimeMask) -
                     (int64_t{1} << 47);
    if ((single.epoch == 0 && offset > 0) || (single.epoch == 1 && offset < 0)) {
      fail("a single " + std::to_string(offset) + " LSB from the cut has epoch " +
           std::to_string(single.epoch));
    }
  }

  std::vector<long> markers = marker_positions(bench);
  if (markers.size() != 1) fail("expected one gate marker");
  fc::DecodedRecord marker = fc::decode_record(bench.actual_records[markers[0]]);
  if (!marker.late || marker.cut_time != cut || marker.number != 0x1D3) {
    fail("gate marker does not carry the late cut and number");
  }
  check_irq(bench, regs::kIrqSwitchDone, true, "switch done");
  std::string summary = bench.summary;
  if (epochs.probed) summary += " epoch-checked=" + std::to_string(epochs.singles);
  return summary + " cut " + std::to_string(lead / kNs) + " ns after T";
}

// switch cancel

// a cancel write, which holds pready low for exactly two cycles whatever its outcome
bool cancel_switch(Bench& bench, const char* when) {
  unsigned waited = 0;
  ApbResult result = bounded_transfer(bench, true, regs::kSwitchCancel, 0x5A, 64, &waited);
  if (waited != 2) {
    fail(std::string("cancel ") + when + " held pready low for " + std::to_string(waited) +
         " cycles, not 2");
  }
  return !result.error;
}

void expect_status(Bench& bench, uint32_t mask, uint32_t expected, const std::string& when) {
  uint32_t status = read_status(bench);
  if ((status & mask) != expected) {
    char text[160];
    std::snprintf(text, sizeof text, "STATUS 0x%x %s, expected 0x%x in mask 0x%x", status,
                  when.c_str(), expected, mask);
    fail(text);
  }
}

constexpr uint32_t kStatusAll = regs::kStatusEpoch | regs::kStatusTableBank | regs::kStatusArmed |
                                regs::kStatusBusy | regs::kStatusLate;

// cancelled before firing, refused when idle, after firing and after done

std::string test_cancel(const TestArgs& args) {
  uint32_t mask = spread_mask(16);
  Bench bench(args.seed, 16);
  bench.start();
  auto singles = bench.generator.generate(scan_config(150, 16, mask), 0);
  configure(bench, hist_bank(0), singles);
  preload_inactive(bench, moved_table(bench, singles, -40, 16));
  bench.set_skews(1000 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);
  if (cancel_switch(bench, "with nothing armed")) fail("cancel with nothing armed was accepted");

  // the first switch, kept from the model, is armed well ahead of its T and cancelled
  while (bench.h.now_time() < start + 1 * kUs) bench.run(16);
  fc::Bank dropped = hist_bank(1, fc::kHighestEnergy);
  dropped.window = 320;
  bench.shadow_bank = bench.active_bank;
  bench.write_shadow_bank(dropped);
  const int64_t dropped_time = start + 6 * kUs;
  bench.apb.arm_switch(static_cast<uint64_t>(dropped_time) & kTimeMask,
                       regs::kArmTableSwap | regs::kArmNewFrame | regs::kArmGate, 0x111);
  expect_status(bench, kStatusAll, regs::kStatusArmed | regs::kStatusBusy, "after arming");
  if (!bench.apb.transfer(true, regs::kShadowBank + regs::kBankWindow, 384).error) {
    fail("shadow write while armed was accepted");
  }
  bench.apb.write(regs::kTableAddr, 31 * 1024 + 1000);
  if (!bench.apb.transfer(true, regs::kTableDataHi, 0xDEAD).error) {
    fail("inactive table write while armed was accepted");
  }
  bench.run(200);
  if (bench.h.now_time() > dropped_time - bench.max_skew()) fail("cancel comes too close to T");
  uint64_t cut_before = read_cut(bench);
  if (!cancel_switch(bench, "before firing")) fail("cancel of an armed switch was refused");
  expect_status(bench, kStatusAll, 0, "right after the cancel");
  if (read_cut(bench) != cut_before) fail("CUT_TIME moved at the cancel");
  if (cancel_switch(bench, "after a cancel")) fail("a second cancel was accepted");

  // the shadow bank and the inactive table are open again
  fc::Bank second = hist_bank(1, fc::kKillAll);
  second.window = 192;
  second.tof_bins = 8;
  second.tof_recip = 65536 / 50;
  bench.write_shadow_bank(second);
  auto moved = moved_table(bench, singles, 35, -12);
  moved.resize(std::min<size_t>(moved.size(), 40));
  write_table(bench, false, moved);

  // T of the cancelled switch passes with no effect
  while (bench.h.now_time() < dropped_time + bench.max_skew() + 2 * kUs) bench.run(16);
  expect_status(bench, kStatusAll, 0, "after the T of the cancelled switch");
  check_irq(bench, regs::kIrqSwitchDone, false, "switch done after a cancel");
  check_irq(bench, regs::kIrqFrameDone, false, "frame done after a cancel");
  bench.reader.poll();
  if (!marker_positions_of(bench.reader.records).empty()) fail("a marker from the cancelled switch");

  // the next switch fires, and a cancel after firing is refused and changes nothing
  const int64_t time = start + 11 * kUs;
  bench.arm_switch(static_cast<uint64_t>(time) & kTimeMask, regs::kArmTableSwap | regs::kArmNewFrame,
                   0x222);
  while (read_status(bench) & regs::kStatusArmed) {
    if (bench.h.now_time() > time + bench.max_skew() + 2 * kUs) fail("second switch never fired");
    bench.run(8);
  }
  bool refused_busy = false;
  if (read_status(bench) & regs::kStatusBusy) {
    if (cancel_switch(bench, "after firing")) fail("cancel after firing was accepted");
    expect_status(bench, regs::kStatusArmed | regs::kStatusEpoch | regs::kStatusTableBank,
                  regs::kStatusEpoch | regs::kStatusTableBank, "after a refused cancel");
    refused_busy = true;
  }
  while (busy(bench)) {
    if (bench.h.now_time() > time + bench.max_skew() + 20 * kUs) fail("second switch never done");
    bench.run(16);
  }
  if (!refused_busy) fail("the switch was done before the cancel after firing could be tried");
  if (cancel_switch(bench, "after done")) fail("cancel after done was accepted");

  CheckOptions options;
  options.latency_target = false;
  std::string summary = finish(bench, options);
  require_fired(bench);
  std::vector<long> markers = marker_positions(bench);
  if (markers.size() != 1) fail("expected one frame marker");
  fc::DecodedRecord marker = fc::decode_record(bench.actual_records[markers[0]]);
  if (marker.number != 0x222 || marker.cut_time != (static_cast<uint64_t>(time) & kTimeMask)) {
    fail("marker of the second switch");
  }
  return summary;
}

// 16 links of list-mode traffic, a table swap and gate switch armed at T = start + 4 us, and the
// model told of it unless the cancel is expected to win

struct RaceArm {
  int64_t time;
  uint64_t armed;
};

RaceArm arm_race(Bench& bench, bool expect_cancel) {
  uint32_t mask = spread_mask(16);
  bench.generator.realistic_calibration = false;
  bench.start();
  auto singles = bench.generator.generate(scan_config(60, 8, mask), 0);
  configure(bench, list_bank(), singles);
  preload_inactive(bench, moved_table(bench, singles, -40, 16));
  bench.set_skews(800 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);
  while (bench.h.now_time() < start + 2 * kUs) bench.run(16);

  fc::Bank next = list_bank(fc::kHighestEnergy);
  next.window = 320;
  next.tof_bins = 6;
  next.tof_recip = 65536 / 60;
  next.tof_half = 180;
  bench.shadow_bank = bench.active_bank;
  bench.write_shadow_bank(next);
  const int64_t time = start + 4 * kUs;
  bench.apb.arm_switch(static_cast<uint64_t>(time) & kTimeMask, regs::kArmTableSwap | regs::kArmGate,
                       0x3C3);
  const uint64_t armed = bench.h.cycle;
  if (!expect_cancel) {
    bench.model->arm_switch(static_cast<uint64_t>(time) & kTimeMask, true, false, true, 0x3C3);
  }
  return {time, armed};
}

// a cancel swept across the firing cycle. Runs are identical up to the cancel, so a run whose
// outcome differs from the one its model was told is run again with the other.

struct CancelRace {
  bool cancelled = false;
  bool rerun = false;
  uint64_t probe_offset = 0;
};

CancelRace cancel_race(const TestArgs& args, long offset, bool expect_cancel) {
  Bench bench(args.seed, 16);
  const auto [time, armed] = arm_race(bench, expect_cancel);

  CancelRace race;
  if (offset < 0) {
    // probe run: the setup cycle of the first STATUS read that shows the switch fired
    for (;;) {
      uint64_t setup = bench.h.cycle;
      if (!(read_status(bench) & regs::kStatusArmed)) {
        race.probe_offset = setup - armed;
        break;
      }
      if (bench.h.now_time() > time + bench.max_skew() + 2 * kUs) fail("switch never fired");
    }
  } else {
    while (bench.h.cycle < armed + static_cast<uint64_t>(offset)) bench.h.step();
    race.cancelled = cancel_switch(bench, "near the firing");
    uint32_t status = read_status(bench);
    if (race.cancelled && (status & kStatusAll) != 0) {
      fail("STATUS " + std::to_string(status) + " after an accepted cancel");
    }
    if (!race.cancelled && (status & (regs::kStatusArmed | regs::kStatusBusy)) != regs::kStatusBusy) {
      fail("STATUS " + std::to_string(status) + " after a refused cancel is not fired and busy");
    }
    if (race.cancelled != expect_cancel) {
      race.rerun = true;
      return race;
    }
  }

  finish(bench);
  size_t markers = marker_positions(bench).size();
  if (race.cancelled) {
    if (markers) fail("a marker after an accepted cancel");
    check_irq(bench, regs::kIrqSwitchDone, false, "switch done after an accepted cancel");
  } else {
    require_fired(bench);
    if (markers != 1) fail("no gate marker after a refused cancel");
    if (read_cut(bench) != (static_cast<uint64_t>(time) & kTimeMask)) fail("CUT_TIME is not T");
  }
  return race;
}

std::string test_cancel_race(const TestArgs& args) {
  long probe = static_cast<long>(cancel_race(args, -1, false).probe_offset);

  // the cancel write starts 14 cycles before the probe's read up to 3 after it
  std::string outcomes;
  long first_refused = -1;
  for (long offset = probe - 14; offset <= probe + 3; offset++) {
    CancelRace race = cancel_race(args, offset, first_refused < 0);
    if (race.rerun) race = cancel_race(args, offset, race.cancelled);
    if (race.rerun) fail("two runs identical up to the cancel gave different outcomes");
    outcomes += race.cancelled ? 'C' : 'F';
    if (!race.cancelled && first_refused < 0) first_refused = offset;
    if (race.cancelled && first_refused >= 0) {
      fail("cancel at offset " + std::to_string(offset) + " accepted after one at " +
           std::to_string(first_refused) + " was refused (" + outcomes + ")");
    }
  }
  if (first_refused < 0 || outcomes.front() != 'C') {
    fail("the sweep did not cross the firing (" + outcomes + ")");
  }
  return "cancel offsets " + std::to_string(probe - 14) + " to " + std::to_string(probe + 3) +
         " after arming, C accepted, F refused: " + outcomes + ", first refused at " +
         std::to_string(first_refused) + ", probe read at " + std::to_string(probe);
}

// a cancel swept across the firing as above, each followed at once by the arm of a second switch,
// which must fire and complete. Its time and number are written before the cancel, so that the
// arm write is the access right after the cancel.

struct CancelRearm {
  bool cancelled = false;
  bool rerun = false;
};

CancelRearm cancel_rearm(const TestArgs& args, long offset, bool expect_cancel) {
  Bench bench(args.seed, 16);
  const auto [time, armed] = arm_race(bench, expect_cancel);

  const int64_t second_time = time + 1500 * kNs;
  const uint64_t second_wrapped = static_cast<uint64_t>(second_time) & kTimeMask;
  bench.apb.write(regs::kSwitchTimeLo, static_cast<uint32_t>(second_wrapped));
  bench.apb.write(regs::kSwitchTimeHi, static_cast<uint32_t>(second_wrapped >> 32) & 0xFFFF);
  bench.apb.write(regs::kSwitchNumber, 0x3C4);

  CancelRearm result;
  while (bench.h.cycle < armed + static_cast<uint64_t>(offset)) bench.h.step();
  result.cancelled = cancel_switch(bench, "near the firing");
  if (result.cancelled != expect_cancel) {
    result.rerun = true;
    return result;
  }

  // a refused cancel leaves the first switch to complete before the second can be armed
  if (result.cancelled) {
    bench.apb.write(regs::kSwitchArm, regs::kArmNewFrame);
  } else {
    while (bench.apb.transfer(true, regs::kSwitchArm, regs::kArmNewFrame).error) {
      if (bench.h.now_time() > time + bench.max_skew() + 20 * kUs) fail("first switch never done");
    }
  }
  bench.model->arm_switch(second_wrapped, false, true, false, 0x3C4);

  while (read_status(bench) & regs::kStatusArmed) {
    if (bench.h.now_time() > second_time + bench.max_skew() + 2 * kUs) {
      fail("switch armed after the cancel at offset " + std::to_string(offset) + " never fired");
    }
    bench.run(8);
  }
  while (busy(bench)) {
    if (bench.h.now_time() > second_time + bench.max_skew() + 20 * kUs) {
      fail("switch armed after the cancel at offset " + std::to_string(offset) + " never done");
    }
    bench.run(16);
  }
  if (read_cut(bench) != second_wrapped) fail("CUT_TIME is not the T of the second switch");

  finish(bench);
  require_fired(bench);
  std::vector<long> markers = marker_positions(bench);
  if (markers.size() != (result.cancelled ? 1u : 2u)) {
    fail("expected " + std::string(result.cancelled ? "one marker" : "two markers") +
         " with the cancel at offset " + std::to_string(offset));
  }
  fc::DecodedRecord last = fc::decode_record(bench.actual_records[markers.back()]);
  if (last.kind != fc::kRecFrame || last.number != 0x3C4 || last.cut_time != second_wrapped) {
    fail("frame marker of the second switch");
  }
  return result;
}

std::string test_cancel_rearm(const TestArgs& args) {
  long probe = static_cast<long>(cancel_race(args, -1, false).probe_offset);

  std::string outcomes;
  long first_refused = -1;
  for (long offset = probe - 14; offset <= probe + 3; offset++) {
    CancelRearm run = cancel_rearm(args, offset, first_refused < 0);
    if (run.rerun) run = cancel_rearm(args, offset, run.cancelled);
    if (run.rerun) fail("two runs identical up to the cancel gave different outcomes");
    outcomes += run.cancelled ? 'C' : 'F';
    if (!run.cancelled && first_refused < 0) first_refused = offset;
  }
  if (first_refused < 0 || outcomes.front() != 'C') {
    fail("the sweep did not cross the firing (" + outcomes + ")");
  }
  return "cancel offsets " + std::to_string(probe - 14) + " to " + std::to_string(probe + 3) +
         " after arming, each followed by an arm that fired: " + outcomes;
}

// the probe checker on every calibrated single across table swaps

std::string test_epoch_check(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = bench.generator.generate(scan_config(220, 20, mask), 0);
  configure(bench, list_bank(), singles);

  // the two tables differ by 1 ns in every time offset, so that the calibrated time tells the
  // epoch of every single, and each swap alternates between them
  preload_inactive(bench, moved_table(bench, singles, -64, 4));
  bench.set_skews(kFullSkew);
  set_time(bench, (int64_t{1} << 48) - 9 * kUs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  // the 2^48 wrap falls between the first two switches
  std::vector<PlannedSwitch> plans(3);
  for (int k = 0; k < 3; k++) {
    plans[k].time = start + (4 + 5 * k) * kUs;
    plans[k].flags = regs::kArmTableSwap | (k == 1 ? regs::kArmNewFrame : 0u);
    plans[k].number = static_cast<unsigned>(k + 1);
    plans[k].bank = list_bank();
    plans[k].bank.window = static_cast<uint32_t>(192 + 64 * k);
  }
  SwitchRun run;
  run_switches(bench, plans, run);
  std::string summary = finish(bench, CheckOptions(), true);
  require_fired(bench);
  return summary;
}

// frame switch with the histogram on, memory read at frame-done

std::string test_frame_hist(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = bench.generator.generate(scan_config(120, 14, mask), 0);
  fc::Bank old_bank = hist_bank(0);
  fc::Bank new_bank = hist_bank(1);
  new_bank.tof_bins = 8;
  new_bank.tof_recip = 65536 / 50;
  configure(bench, old_bank, singles);
  bench.set_skews(1500 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  // memory of the old frame's buffers as it is when frame-done is first seen
  auto in_frame = [](uint64_t addr, unsigned frame) {
    uint64_t prompt = kPromptBase + frame * kFrameStep, delayed = kDelayedBase + frame * kFrameStep;
    return (addr >= prompt && addr < prompt + 0x10000000) ||
           (addr >= delayed && addr < delayed + 0x10000000);
  };
  std::map<uint64_t, uint16_t> at_done;
  bool done_seen = false;
  uint64_t done_cycle = 0;
  SwitchRun run;
  run.poll_cycles = 16;
  auto take_snapshot = [&](Bench& b) {
    done_seen = true;
    done_cycle = b.h.cycle;
    for (const auto& [line_addr, line] : b.h.memory.lines()) {
      if (!in_frame(line_addr, 0)) continue;
      for (int i = 0; i < 32; i += 2) {
        uint16_t value = static_cast<uint16_t>(line[i] | (line[i + 1] << 8));
        if (value) at_done[line_addr + i] = value;
      }
    }
  };
  run.on_poll = [&](Bench& b) {
    if (!done_seen && ((b.apb.read(regs::kIrqRaw) >> regs::kIrqFrameDone) & 1)) take_snapshot(b);
  };

  // frame-done comes no later than switch-done
  run.on_done = [&](Bench& b, size_t) {
    if (done_seen) return;
    if (!((b.apb.read(regs::kIrqRaw) >> regs::kIrqFrameDone) & 1)) {
      fail("switch done while frame-done is not raised");
    }
    take_snapshot(b);
  };
  std::vector<PlannedSwitch> plans(1);
  plans[0].time = start + 6 * kUs;
  plans[0].flags = regs::kArmNewFrame;
  plans[0].number = 2;
  plans[0].bank = new_bank;
  run_switches(bench, plans, run);
  CheckOptions options;
  options.latency_target = false;
  std::string summary = finish(bench, options);
  require_fired(bench);

  // every old-frame count was in memory at frame-done, and frame totals match the model
  std::map<uint64_t, uint16_t> old_expected;
  uint64_t totals[2] = {0, 0}, expected_totals[2] = {0, 0};
  for (const auto& [addr, value] : bench.model->hist()) {
    if (in_frame(addr, 0)) old_expected[addr] = value;
  }
  for (size_t index : bench.model->event_order()) {
    const fc::Event& event = bench.model->events()[index];
    if (event.reject == fc::Reject::kNone && event.to_hist) expected_totals[event.epoch]++;
  }
  for (const auto& [addr, value] : old_expected) {
    auto found = at_done.find(addr);
    uint16_t seen = found == at_done.end() ? 0 : found->second;
    if (seen != value) {
      char text[120];
      std::snprintf(text, sizeof text,
                    "old-frame count at 0x%llx was %u at frame-done, expected %u",
                    static_cast<unsigned long long>(addr), seen, value);
      fail(text);
    }
  }
  if (at_done.size() != old_expected.size()) fail("old frame holds a count the model has not");
  for (const auto& [line_addr, line] : bench.h.memory.lines()) {
    for (int i = 0; i < 32; i += 2) {
      uint16_t value = static_cast<uint16_t>(line[i] | (line[i + 1] << 8));
      if (in_frame(line_addr, 0)) totals[0] += value;
      if (in_frame(line_addr, 1)) totals[1] += value;
    }
  }
  if (totals[0] != expected_totals[0] || totals[1] != expected_totals[1] || !totals[0] ||
      !totals[1]) {
    fail("frame totals " + std::to_string(totals[0]) + "/" + std::to_string(totals[1]) +
         ", expected " + std::to_string(expected_totals[0]) + "/" +
         std::to_string(expected_totals[1]));
  }
  char text[96];
  std::snprintf(
      text, sizeof text, " frame totals %llu/%llu, frame-done seen %.0f ns before switch-done",
      static_cast<unsigned long long>(totals[0]), static_cast<unsigned long long>(totals[1]),
      cycles_to_ns(static_cast<double>(plans[0].done_cycle) - static_cast<double>(done_cycle)));
  return summary + text;
}

// latency bounds under histogram back-pressure

constexpr double kRatedIncrementsPerCycle = 40.0 / 425.0;
constexpr double kListTargetNs = 2500;
constexpr double kCountBoundNs = 2808;

struct BacklogResult {
  double backlog_max_ns = 0;
  double list_max_ns = 0;
  double list_bound_ns = 0;
  double count_max_ns = 0;
  double count_bound_ns = 0;
};

// latency of each event against its backlog bound
BacklogResult check_backlog_bound(Bench& bench) {
  const fc::Model& model = *bench.model;
  const auto& events = model.events();
  std::vector<double> entry(events.size(), -1);
  std::vector<double> backlog(events.size(), 0);
  for (size_t index = 0; index < events.size(); index++) {
    const fc::Event& event = events[index];
    uint64_t seq =
        std::max(model.singles()[event.single_a].seq, model.singles()[event.single_b].seq);
    if (seq < bench.beat_cycles.size()) entry[index] = static_cast<double>(bench.beat_cycles[seq]);
  }

  std::vector<size_t> order;
  std::vector<double> ahead;
  double queued = 0;
  for (size_t index : model.event_order()) {
    const fc::Event& event = events[index];
    if (event.reject != fc::Reject::kNone || entry[index] < 0) continue;
    order.push_back(index);
    ahead.push_back(queued);
    if (event.to_hist) queued++;
  }
  // events reach the histogrammer in output order, so event q arrives no later than the
  // earliest entry among the events from q to p
  for (size_t p = 0; p < order.size(); p++) {
    double earliest = entry[order[p]];
    double worst = 0;
    for (size_t q = p; q-- > 0;) {
      earliest = std::min(earliest, entry[order[q]]);
      double wait = (ahead[p] - ahead[q]) / kRatedIncrementsPerCycle;
      worst = std::max(worst, wait - (entry[order[p]] - earliest));
    }
    backlog[order[p]] = worst;
  }

  BacklogResult result;
  auto over = [&](double latency, double bound, size_t index, const char* what) {
    if (latency <= bound) return;
    char text[160];
    std::snprintf(text, sizeof text,
                  "%s latency %.0f ns of event %zu over its bound of %.0f ns (backlog %.0f ns)",
                  what, latency, index, bound, cycles_to_ns(backlog[index]));
    fail(text);
  };
  for (double value : backlog) {
    result.backlog_max_ns = std::max(result.backlog_max_ns, cycles_to_ns(value));
  }

  // list-mode records, matched to their events by content
  std::map<uint64_t, std::vector<long>> by_word;
  const auto& expected = model.records();
  for (size_t i = 0; i < expected.size(); i++) {
    if (expected[i].event >= 0) by_word[expected[i].word].push_back(static_cast<long>(i));
  }
  std::map<uint64_t, size_t> used;
  constexpr uint64_t kLapBit = uint64_t{1} << 61;
  for (const RingRecord& record : bench.reader.records) {
    auto found = by_word.find(record.data & ~kLapBit);
    if (found == by_word.end() || record.write_error) continue;
    size_t& next = used[found->first];
    if (next >= found->second.size()) continue;
    size_t index = static_cast<size_t>(expected[found->second[next++]].event);
    if (entry[index] < 0) continue;
    double latency = cycles_to_ns(static_cast<double>(record.w_cycle) - entry[index]);
    double bound = kListTargetNs + cycles_to_ns(backlog[index]);
    over(latency, bound, index, "list-mode");
    if (latency > result.list_max_ns) {
      result.list_max_ns = latency;
      result.list_bound_ns = bound;
    }
  }

  // the k-th increment of a counter is in memory once a write carries the value k
  std::map<uint64_t, unsigned> increments;
  for (size_t index : model.event_order()) {
    const fc::Event& event = events[index];
    if (event.reject != fc::Reject::kNone || !event.to_hist) continue;
    unsigned target = ++increments[event.hist_addr];
    auto writes = bench.h.memory.counter_writes.find(event.hist_addr);
    if (target > 0xFFFF || entry[index] < 0 || writes == bench.h.memory.counter_writes.end()) {
      continue;
    }
    for (const auto& write : writes->second) {
      if (write.value < target || static_cast<double>(write.cycle) < entry[index]) continue;
      double latency = cycles_to_ns(static_cast<double>(write.cycle) - entry[index]);
      double bound = kCountBoundNs + cycles_to_ns(backlog[index]);
      over(latency, bound, index, "histogram");
      if (latency > result.count_max_ns) {
        result.count_max_ns = latency;
        result.count_bound_ns = bound;
      }
      break;
    }
  }
  return result;
}

// histogram increments per microsecond of raw time in each epoch, whose ends are given in
// microseconds after the start
std::vector<double> increment_rates(Bench& bench, int64_t start,
                                    const std::vector<double>& ends) {
  std::vector<double> counts(ends.size(), 0);
  for (const fc::Event& event : bench.model->events()) {
    if (event.reject != fc::Reject::kNone || !event.to_hist) continue;
    uint64_t raw = std::max(bench.model->singles()[event.single_a].raw_time,
                            bench.model->singles()[event.single_b].raw_time);
    double offset = static_cast<double>((raw - static_cast<uint64_t>(start)) & kTimeMask) / kUs;
    size_t epoch = 0;
    while (epoch + 1 < ends.size() && offset >= ends[epoch]) epoch++;
    counts[epoch]++;
  }
  for (size_t epoch = 0; epoch < ends.size(); epoch++) {
    counts[epoch] /= ends[epoch] - (epoch ? ends[epoch - 1] : 0);
  }
  return counts;
}

std::string backlog_summary(const BacklogResult& result) {
  char text[200];
  std::snprintf(text, sizeof text,
                " backlog max %.0f ns, list-mode max %.0f ns (bound %.0f ns), histogram max "
                "%.0f ns (bound %.0f ns)",
                result.backlog_max_ns, result.list_max_ns, result.list_bound_ns,
                result.count_max_ns, result.count_bound_ns);
  return text;
}

// an epoch switch and a frame switch at 340 Mcps with full skew

std::string test_340(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.start();
  // the generator delivers slightly less than its nominal rate
  const double duration_us = 18;
  auto singles = bench.generator.generate(scan_config(362, duration_us, mask), 0);
  if (links == 32 && singles.size() < 340 * duration_us) {
    fail("scan rate " + std::to_string(singles.size() / duration_us) + " Mcps is below 340");
  }
  fc::Bank first = hist_bank(0);
  first.control = 0x700;
  fc::Bank second = hist_bank(0, fc::kHighestEnergy);
  second.control = 0x700 | fc::kHighestEnergy;
  second.window = 320;
  second.delay = 12800;
  second.tof_bins = 8;
  second.tof_recip = 65536 / 50;
  fc::Bank third = second;
  third.hist_prompt_base = kPromptBase + kFrameStep;
  third.hist_delayed_base = kDelayedBase + kFrameStep;
  configure(bench, first, singles);
  preload_inactive(bench, moved_table(bench, singles, 0, 12));
  bench.set_skews(kSkewBound);
  set_time(bench, 0x0000340340000000LL);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  std::vector<PlannedSwitch> plans(2);
  plans[0].time = start + 5 * kUs;
  plans[0].flags = regs::kArmTableSwap | regs::kArmGate;
  plans[0].number = 1;
  plans[0].bank = second;
  plans[1].time = start + 12 * kUs;
  plans[1].flags = regs::kArmNewFrame;
  plans[1].number = 2;
  plans[1].bank = third;
  SwitchRun run;
  run_switches(bench, plans, run);

  // take-all prompts of the first epoch reach the histogrammer at over twice its rated rate,
  // so the sorter is held back and both outputs are checked against the backlog bound
  CheckOptions options;
  options.latency_target = false;
  options.full_skew = true;
  std::string summary = finish(bench, options);
  require_fired(bench);
  summary += backlog_summary(check_backlog_bound(bench));
  std::vector<double> rates = increment_rates(bench, start, {5, 12, duration_us});
  char rate_text[96];
  std::snprintf(rate_text, sizeof rate_text, ", histogram %.1f, %.1f and %.1f M increments/s",
                rates[0], rates[1], rates[2]);
  summary += rate_text;

  for (const fc::Single& single : bench.model->singles()) {
    if (single.fate == fc::Fate::kLate || single.fate == fc::Fate::kNoReference) {
      fail("stimulus has a late or unreferenced single");
    }
  }
  const auto& counters = bench.last_global;
  for (unsigned index : {regs::kCntLate, regs::kCntReorderDrop, regs::kCntHistoryLost,
                         regs::kCntRecordsDropped, regs::kCntRecordsLost}) {
    if (counters[index]) fail("loss counter " + std::to_string(index) + " is not zero");
  }
  char text[200];
  std::snprintf(text, sizeof text,
                " rate %.0f Mcps skew %.0f ns prompts=%u delayeds=%u increments=%u records=%u, "
                "all equal to the model",
                singles.size() / duration_us, static_cast<double>(bench.max_skew()) / kNs,
                counters[fc::kCntPrompts], counters[fc::kCntDelayeds], counters[fc::kCntHistIncr],
                counters[fc::kCntRecords]);
  return summary + text;
}

// the same switches with the histogram kept below its rated increment rate, so that the latency
// target applies across both switches

std::string test_340_rated(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = spread_mask(links);
  Bench bench(args.seed, links);
  bench.start();
  const double duration_us = 18;
  auto singles = bench.generator.generate(scan_config(362, duration_us, mask), 0);
  if (links == 32 && singles.size() < 340 * duration_us) {
    fail("scan rate " + std::to_string(singles.size() / duration_us) + " Mcps is below 340");
  }

  // list mode only in the first epoch, then highest-energy prompts histogrammed with the pairs
  // of every fourth module rejected, which keeps them under 40 M/s
  fc::Bank first = hist_bank(0);
  first.control = 0x300;
  fc::Bank second = hist_bank(0, fc::kHighestEnergy);
  second.control = 0x700 | fc::kHighestEnergy;
  second.window = 320;
  second.delay = 12800;
  for (size_t row = 0; row < second.fov.size(); row += 4) second.fov[row] = 0;
  second.tof_bins = 8;
  second.tof_recip = 65536 / 50;
  fc::Bank third = second;
  third.hist_prompt_base = kPromptBase + kFrameStep;
  third.hist_delayed_base = kDelayedBase + kFrameStep;
  configure(bench, first, singles);
  preload_inactive(bench, moved_table(bench, singles, 0, 12));
  bench.set_skews(kSkewBound);
  set_time(bench, 0x0000340340000000LL);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  std::vector<PlannedSwitch> plans(2);
  plans[0].time = start + 5 * kUs;
  plans[0].flags = regs::kArmTableSwap | regs::kArmGate;
  plans[0].number = 1;
  plans[0].bank = second;
  plans[1].time = start + 12 * kUs;
  plans[1].flags = regs::kArmNewFrame;
  plans[1].number = 2;
  plans[1].bank = third;
  SwitchRun run;
  run_switches(bench, plans, run);

  CheckOptions options;
  options.latency_target = false;
  options.full_skew = true;
  std::string summary = finish(bench, options);
  require_fired(bench);

  std::vector<double> rates = increment_rates(bench, start, {5, 12, duration_us});
  if (rates[0] > 0 || rates[1] > 40 || rates[2] > 40) {
    char text[120];
    std::snprintf(text, sizeof text,
                  "stimulus histograms %.1f, %.1f and %.1f M increments/s, above the rated 40 M/s",
                  rates[0], rates[1], rates[2]);
    fail(text);
  }

  const auto& counters = bench.last_global;
  for (unsigned index : {regs::kCntLate, regs::kCntReorderDrop, regs::kCntHistoryLost,
                         regs::kCntRecordsDropped, regs::kCntRecordsLost}) {
    if (counters[index]) fail("loss counter " + std::to_string(index) + " is not zero");
  }
  BacklogResult result = check_backlog_bound(bench);
  if (result.list_max_ns > kListTargetNs) {
    char text[96];
    std::snprintf(text, sizeof text, "list-mode latency %.0f ns over the 2500 ns target",
                  result.list_max_ns);
    fail(text);
  }
  char text[160];
  std::snprintf(text, sizeof text, " rate %.0f Mcps, histogram %.1f and %.1f M increments/s",
                singles.size() / duration_us, rates[1], rates[2]);
  return summary + backlog_summary(result) + text;
}

}  // namespace

void add_switch_tests(std::map<std::string, TestBody>& registry) {
  registry["switch_pair_split"] = test_pair_split;
  registry["switch_pair_split_swap"] = test_pair_split_swap;
  registry["switch_pair_split_frame"] = test_pair_split_frame;
  registry["switch_idle"] = test_idle;
  registry["switch_back_to_back"] = test_back_to_back;
  registry["switch_table_only"] = test_table_only;
  registry["switch_gate"] = test_gate;
  registry["switch_frame"] = test_frame;
  registry["switch_stalled"] = test_stalled;
  registry["switch_delay"] = test_delay;
  registry["switch_settings"] = test_settings;
  registry["switch_hold_bound"] = test_hold_bound;
  registry["switch_late"] = test_late;
  registry["late_arm_traffic"] = test_late_traffic;
  registry["switch_epoch_check"] = test_epoch_check;
  registry["switch_frame_hist"] = test_frame_hist;
  registry["switch_340"] = test_340;
  registry["switch_340_rated"] = test_340_rated;
  registry["switch_cancel"] = test_cancel;
  registry["switch_cancel_race"] = test_cancel_race;
  registry["switch_cancel_rearm"] = test_cancel_rearm;
}
