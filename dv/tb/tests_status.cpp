#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "probe.h"
#include "tests.h"

namespace {

constexpr int64_t kNs = kLsbPerNs;
constexpr int64_t kUs = 1000 * kNs;
constexpr uint64_t kRingBase = 0x0030000000ull;
constexpr uint32_t kRingSize = 64 * 1024;
constexpr uint64_t kPromptBase = 0x0300000000ull;
constexpr uint64_t kDelayedBase = 0x0320000000ull;
constexpr uint64_t kLapBit = uint64_t{1} << 61;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

uint32_t local_index(int ring, int offset) { return static_cast<uint32_t>(ring << 4 | offset); }

uint32_t spread_mask(int links) {
  uint32_t mask = 0;
  for (int i = 0; i < links; i++) mask |= 1u << (i * 32 / links);
  return mask;
}

// build configuration as the block reports it

struct Build {
  int links = 32;
  bool hist = true;
  bool delayed = true;
};

Build read_build(Bench& bench) {
  uint32_t value = bench.apb.read(regs::kBuild);
  Build build;
  build.links = static_cast<int>(value & 0xFF);
  build.hist = (value >> 8) & 1;
  build.delayed = (value >> 9) & 1;
  return build;
}

void fresh_model(Bench& bench, const Build& build) {
  bench.new_model();
  fc::Global global;
  global.num_links = build.links;
  global.hist_en = build.hist;
  global.delayed_en = build.delayed;
  global.skew = bench.skew_register;
  bench.model = std::make_unique<fc::Model>(global);
}

Build begin(Bench& bench) {
  bench.skew_register = 128000;
  bench.flush_register = 64;
  bench.h.reset(8);
  if (bench.apb.read(regs::kId) != regs::kIdValue) fail("ID register");
  Build build = read_build(bench);
  fresh_model(bench, build);
  return build;
}

// the model takes S at construction, so this comes before any bank or table write
void set_globals(Bench& bench, const Build& build, uint32_t skew, uint32_t flush = 64,
                 uint32_t age = 43) {
  bench.apb.write(regs::kSkew, skew);
  bench.apb.write(regs::kFlush, flush);
  bench.apb.write(regs::kHistAge, age);
  bench.skew_register = skew;
  bench.flush_register = flush;
  fresh_model(bench, build);
}

fc::Bank list_bank(unsigned policy = fc::kTakeAll) {
  fc::Bank bank;
  bank.control = 0x300 | policy;
  bank.radial = 256;
  return bank;
}

fc::Bank hist_bank(unsigned policy = fc::kTakeAll) {
  fc::Bank bank;
  bank.control = 0xF00 | policy;
  bank.radial = 256;
  bank.tof_bins = 16;
  bank.tof_half = 200;
  bank.tof_recip = 65536 / 25;
  bank.hist_prompt_base = kPromptBase;
  bank.hist_delayed_base = kDelayedBase;
  bank.stride_radial = 16;
  bank.stride_view = 256 * 16;
  bank.stride_plane = 256 * 256 * 16;
  return bank;
}

using Table = std::map<uint32_t, CalibrationEntry>;

void load_table(Bench& bench, const Table& table, bool active = true) {
  std::vector<std::pair<uint32_t, uint64_t>> entries;
  for (const auto& [crystal, entry] : table) entries.push_back({crystal, entry.encode()});
  bench.apb.load_table(active, entries);
  for (const auto& [crystal, word] : entries) {
    bench.model->set_table(active ? fc::kActive : fc::kShadow, crystal, word);
  }
}

void add_entries(Table& table, const std::vector<ScanSingle>& singles) {
  for (const auto& single : singles) {
    if (single.local < 1024) table.emplace(single.crystal(), CalibrationEntry());
  }
}

// raw time and raw energy as given, for tables with zero offset and unit gain
ScanSingle single_at(int link, uint32_t local, int64_t raw, uint32_t energy = 2044,
                     bool pileup = false) {
  ScanSingle single;
  single.link = link;
  single.local = local;
  single.raw_time = raw;
  single.true_time = raw;
  single.energy = energy;
  single.pileup = pileup;
  return single;
}

struct Beat {
  int link;
  int64_t time;
  uint64_t data;
};

Beat beat_of(const ScanSingle& single) { return {single.link, single.raw_time, encode_single(single)}; }

// every beat of a link must come later than what its queue already holds
void send(Bench& bench, std::vector<Beat> beats) {
  std::stable_sort(beats.begin(), beats.end(),
                   [](const Beat& a, const Beat& b) { return a.time < b.time; });
  for (const Beat& beat : beats) {
    auto& queue = bench.h.links[beat.link].queue;
    if (!queue.empty() && queue.back().time > beat.time) fail("stimulus queued out of order");
    LinkBeat entry;
    entry.kind = BeatKind::kRaw;
    entry.time = beat.time;
    entry.data = beat.data;
    queue.push_back(entry);
  }
}

void run_until(Bench& bench, int64_t common_time) {
  while (bench.h.now_time() < common_time) bench.run(16);
}

uint64_t snapshot_cycle(Bench& bench) {
  bench.apb.write(regs::kSnapshot, 1);
  uint64_t cycle = bench.h.cycle - 1;
  bench.last_global = bench.apb.snapshot_counters();
  bench.last_link_singles = bench.apb.snapshot_links(regs::kLinkSingles, 32);
  bench.last_link_loss = bench.apb.snapshot_links(regs::kLinkLoss, 32);
  return cycle;
}

void expect_equal(uint64_t got, uint64_t expected, const std::string& what) {
  if (got != expected) {
    fail(what + " is " + std::to_string(got) + ", expected " + std::to_string(expected));
  }
}

void check_irq_pins(Bench& bench) {
  uint32_t raw = bench.apb.read(regs::kIrqRaw);
  uint32_t enable = bench.apb.read(regs::kIrqEnable);
  uint32_t status = bench.apb.read(regs::kIrqStatus);
  if (status != (raw & enable)) {
    fail("IRQ_STATUS " + hex(status) + " is not IRQ_RAW " + hex(raw) + " & IRQ_ENABLE " + hex(enable));
  }
  bench.run(2);
  uint32_t again = bench.apb.read(regs::kIrqRaw);
  bool pending = (again & enable) != 0;
  if (again == raw && bench.h.irq != pending) fail("irq_o is not the OR of enabled pending sources");
}

// model state of a trial run, from the singles in plain time order

std::unique_ptr<fc::Model> trial_model(Bench& bench, const std::vector<ScanSingle>& singles,
                                       uint32_t mask, const Build& build,
                                       const std::function<void(fc::Model&)>& configure) {
  fc::Global global;
  global.num_links = build.links;
  global.hist_en = build.hist;
  global.delayed_en = build.delayed;
  global.link_enable = mask;
  global.skew = bench.skew_register;
  auto trial = std::make_unique<fc::Model>(global);
  configure(*trial);
  TrialHeartbeats heartbeats(*trial);
  for (int link = 0; link < kMaxLinks; link++) {
    if ((mask >> link) & 1) heartbeats.send(link, singles.front().raw_time - kUs);
  }
  for (const auto& single : singles) {
    heartbeats.send(single.link, single.raw_time);
    trial->beat(single.link, encode_single(single));
  }
  for (int link = 0; link < kMaxLinks; link++) {
    if ((mask >> link) & 1) heartbeats.send(link, singles.back().raw_time + 5 * kUs);
  }
  trial->finish();
  return trial;
}

ScanConfig scan_config(double rate, double duration_us, uint32_t mask) {
  ScanConfig config;
  config.rate_mcps = rate;
  config.duration_us = duration_us;
  config.link_mask = mask;
  Source point;
  point.x0 = 4;
  point.y0 = -2;
  point.weight = 2;
  config.sources.push_back(point);
  Source line;
  line.line = true;
  line.x0 = -10;
  line.y0 = -8;
  line.z0 = -3;
  line.x1 = 12;
  line.y1 = 10;
  line.z1 = 3;
  config.sources.push_back(line);
  return config;
}

void shift_times(std::vector<ScanSingle>& singles, int64_t offset) {
  for (auto& single : singles) {
    single.raw_time += offset;
    single.true_time += offset;
  }
}

// stimulus is planned from the time at which links could start, and the module clocks are
// wound back to that point after the setup writes, which take an unknown number of cycles
struct Plan {
  int64_t mark;
  int64_t base;
};

Plan plan(Bench& bench, int64_t margin_ns = 300) { return {bench.h.now_time(), bench.scan_start(margin_ns)}; }

void rewind(Bench& bench, const Plan& plan) { bench.h.time_base -= bench.h.now_time() - plan.mark; }

// errors on arrival

void check_link_stage(Bench& bench, bool link_error, const char* stage) {
  const fc::Counters expected = bench.model->counters();
  snapshot_cycle(bench);
  for (unsigned index : {0u, 1u, 2u, 3u, 4u, 25u}) {
    expect_equal(bench.last_global[index], expected.global[index],
                 std::string(stage) + ": COUNT[" + std::to_string(index) + "]");
  }
  for (int link = 0; link < kMaxLinks; link++) {
    expect_equal(bench.last_link_loss[link], expected.link_loss[link],
                 std::string(stage) + ": LINK_LOSS[" + std::to_string(link) + "]");
  }
  uint32_t raw = bench.apb.read(regs::kIrqRaw);
  if (((raw >> regs::kIrqLinkError) & 1) != (link_error ? 1u : 0u)) {
    fail(std::string(stage) + (link_error ? ": link-error interrupt not raised"
                                          : ": link-error interrupt raised"));
  }
  check_irq_pins(bench);
  if (!link_error) return;

  bench.apb.write(regs::kIrqStatus, 1u << regs::kIrqLinkError);
  bench.run(4);
  if ((bench.apb.read(regs::kIrqRaw) >> regs::kIrqLinkError) & 1) {
    fail(std::string(stage) + ": link-error interrupt not cleared by W1C");
  }
  if (bench.h.irq) fail(std::string(stage) + ": irq_o high after the clear");
}

std::string test_errors_link(const TestArgs& args) {
  Bench bench(args.seed, 6);
  Build build = begin(bench);
  set_globals(bench, build, 64000);

  const int lead = 0, format_link = 4, crystal_link = 8, fresh_link = 12, order_link = 16,
            late_link = 24;
  const uint32_t main_mask = 1u << lead | 1u << format_link | 1u << crystal_link |
                             1u << order_link | 1u << late_link;
  for (auto& link : bench.h.links) link.skew = 0;
  bench.h.links[format_link].skew = 50 * kNs;
  bench.h.links[crystal_link].skew = 100 * kNs;
  bench.h.links[order_link].skew = 150 * kNs;
  bench.h.links[late_link].skew = 2300 * kNs;

  const Plan timing = plan(bench);
  const int64_t base = timing.base;
  std::vector<ScanSingle> good;
  const int pairs[][2] = {{lead, order_link}, {format_link, crystal_link}, {fresh_link, lead}};
  int n = 0;
  for (int64_t t = base + 300 * kNs; t < base + 10000 * kNs; t += 250 * kNs, n++) {
    const int* pair = pairs[n % 3];
    if (pair[0] == fresh_link && t < base + 4000 * kNs) pair = pairs[0];
    good.push_back(single_at(pair[0], local_index(10 + n % 40, n % 16), t));
    good.push_back(single_at(pair[1], local_index(20 + n % 30, (n * 7) % 16), t + 37 + n % 50));
  }

  // the delay equals the pair spacing, so every opener has the previous pair as delayed partners
  fc::Bank bank = hist_bank();
  bank.delay = 250 * kNs;
  bench.write_active_bank(bank);
  Table table;
  add_entries(table, good);
  add_entries(table, {single_at(order_link, local_index(41, 2), 0),
                      single_at(order_link, local_index(40, 1), 0),
                      single_at(late_link, local_index(8, 8), 0),
                      single_at(late_link, local_index(9, 9), 0)});
  load_table(bench, table);
  bench.setup_ring(kRingBase, kRingSize);
  bench.apb.write(regs::kIrqEnable, 1u << regs::kIrqLinkError);

  // a disabled link whose first heartbeat is discarded, so its next single has no reference
  LinkDriver& fresh = bench.h.links[fresh_link];
  fresh.heartbeat_min = fresh.heartbeat_max = 3000 * kNs;
  rewind(bench, timing);
  fresh.start(base + 500 * kNs);
  std::vector<Beat> beats;
  beats.push_back(beat_of(single_at(fresh_link, local_index(5, 5), base + 700 * kNs)));
  beats.push_back(beat_of(single_at(fresh_link, local_index(6, 5), base + 900 * kNs)));
  beats.push_back(beat_of(single_at(fresh_link, local_index(7, 5), base + 2800 * kNs)));

  bench.set_link_enable(main_mask);

  // reserved kinds, a bad crystal, an old single and an old heartbeat, two late singles
  beats.push_back({format_link, base + 4500 * kNs, uint64_t{2} << 62 | 0x1234});
  beats.push_back({format_link, base + 4510 * kNs, uint64_t{3} << 62 | 0x5678});
  beats.push_back(beat_of(single_at(crystal_link, 0x400 | local_index(3, 3), base + 6000 * kNs)));
  beats.push_back(beat_of(single_at(order_link, local_index(40, 1), base + 7580 * kNs)));
  Beat old_single = beat_of(single_at(order_link, local_index(41, 2), base + 7500 * kNs));
  old_single.time = base + 7580 * kNs + 1;
  beats.push_back(old_single);
  beats.push_back({order_link, base + 7820 * kNs,
                   uint64_t{1} << 62 | (static_cast<uint64_t>(base + 7400 * kNs) & kTimeMask)});
  beats.push_back(beat_of(single_at(late_link, local_index(8, 8), base + 9000 * kNs)));
  beats.push_back(beat_of(single_at(late_link, local_index(9, 9), base + 9100 * kNs)));
  for (const auto& single : good) beats.push_back(beat_of(single));
  send(bench, beats);

  // the discarded heartbeat fixes the next one 3 us later, after which the link keeps the contract
  run_until(bench, base + 600 * kNs);
  fresh.heartbeat_min = 16 * kNs;
  fresh.heartbeat_max = 56 * kNs;
  run_until(bench, base + 1100 * kNs);
  if (bench.model->counters().global[fc::kCntLinkDisabled] != 3) {
    fail("disabled link delivered " +
         std::to_string(bench.model->counters().global[fc::kCntLinkDisabled]) + " beats, not 3");
  }
  check_link_stage(bench, false, "disabled link");

  bench.set_link_enable(main_mask | 1u << fresh_link);
  if (bench.h.now_time() > base + 2600 * kNs) fail("link enabled too late for the unreferenced single");
  run_until(bench, base + 3200 * kNs);
  check_link_stage(bench, true, "no reference");
  run_until(bench, base + 5000 * kNs);
  check_link_stage(bench, true, "reserved kind");
  run_until(bench, base + 6500 * kNs);
  check_link_stage(bench, true, "bad crystal");
  run_until(bench, base + 8500 * kNs);
  check_link_stage(bench, true, "out of order");
  run_until(bench, base + 12500 * kNs);
  const fc::Counters expected = bench.model->counters();
  snapshot_cycle(bench);
  expect_equal(bench.last_global[fc::kCntLate], expected.global[fc::kCntLate], "late: COUNT[3]");
  expect_equal(bench.last_link_loss[late_link], expected.link_loss[late_link], "late: LINK_LOSS");
  if ((bench.apb.read(regs::kIrqRaw) >> regs::kIrqLinkError & 1) == 0) {
    fail("late: link-error interrupt not raised");
  }

  bench.drain();
  bench.check();
  const auto& counters = bench.last_global;
  expect_equal(counters[fc::kCntFormat], 2, "COUNT[0]");
  expect_equal(counters[fc::kCntNoReference], 1, "COUNT[1]");
  expect_equal(counters[fc::kCntBadCrystal], 1, "COUNT[2]");
  expect_equal(counters[fc::kCntLate], 2, "COUNT[3]");
  expect_equal(counters[fc::kCntOutOfOrder], 2, "COUNT[4]");
  if (counters[fc::kCntLinkDisabled] < 3) fail("COUNT[25] below the three disabled-link beats");

  // build options
  if (!build.hist) {
    if (bench.h.memory.read_count) fail("AXI reads in a build without histogrammer");
    if (!bench.model->hist().empty()) fail("model expects histogram counts without histogrammer");
  } else if (bench.model->hist().empty()) {
    fail("no histogram count expected from the stimulus");
  }
  if (!build.delayed) {
    expect_equal(counters[fc::kCntDelayeds], 0, "COUNT[17] without delayed window");
  } else if (!counters[fc::kCntDelayeds]) {
    fail("no delayed event from the stimulus");
  }
  char text[48];
  std::snprintf(text, sizeof text, " (build hist=%d delayed=%d)", build.hist, build.delayed);
  return bench.summary + text;
}

// a forward jump of 2^14 LSB or more between singles, checked against the rule directly
std::string test_errors_link_jump(const TestArgs& args) {
  Bench bench(args.seed, 2);
  Build build = begin(bench);
  set_globals(bench, build, 128000);
  for (auto& link : bench.h.links) link.skew = 0;
  bench.h.links[16].skew = 80 * kNs;
  const Plan timing = plan(bench);
  const int64_t base = timing.base;
  std::vector<ScanSingle> good;
  for (int i = 0; i < 30; i++) {
    int64_t t = base + (400 + 300 * i) * kNs;
    good.push_back(single_at(0, local_index(10 + i, i % 16), t));
    good.push_back(single_at(16, local_index(20 + i, (i * 5) % 16), t + 45));
  }
  bench.write_active_bank(list_bank());
  Table table;
  add_entries(table, good);
  table.emplace(local_index(50, 1), CalibrationEntry());
  table.emplace(local_index(51, 2), CalibrationEntry());
  load_table(bench, table);
  bench.setup_ring(kRingBase, kRingSize);
  rewind(bench, timing);
  bench.set_link_enable(1u << 0 | 1u << 16);

  // both follow a good single at once, so P is that single's time
  std::vector<Beat> beats;
  for (const auto& single : good) beats.push_back(beat_of(single));
  const int64_t anchor = good[20].raw_time;
  Beat exact = beat_of(single_at(0, local_index(50, 1), anchor + 16384));
  exact.time = anchor + 1;
  Beat beyond = beat_of(single_at(0, local_index(51, 2), anchor + 16384 + 500));
  beyond.time = anchor + 2;
  beats.push_back(exact);
  beats.push_back(beyond);
  send(bench, beats);
  bench.drain();

  snapshot_cycle(bench);
  expect_equal(bench.last_global[fc::kCntOutOfOrder], 2, "COUNT[4] after two forward jumps");
  expect_equal(bench.last_link_loss[0], 2, "LINK_LOSS[0]");
  expect_equal(bench.last_link_singles[0], 30, "LINK_SINGLES[0]");
  expect_equal(bench.last_link_singles[16], 30, "LINK_SINGLES[16]");
  for (unsigned index : {0u, 1u, 2u, 3u}) expect_equal(bench.last_global[index], 0, "COUNT[" + std::to_string(index) + "]");
  expect_equal(bench.last_global[fc::kCntMerged], 60, "COUNT[5]");
  return "forward jumps dropped";
}

// drops inside the pipeline

std::string pipeline_main(const TestArgs& args) {
  Bench bench(args.seed, 17);
  Build build = begin(bench);
  set_globals(bench, build, 128000);
  const uint32_t mask = 0xFFFFu | 1u << 16 | 1u << 24;
  for (auto& link : bench.h.links) link.skew = (link.link % 5) * 40 * kNs;

  fc::Bank bank = list_bank();
  bank.delay = 64000;
  bank.radial = 200;
  bank.control |= regs::kControlPileupReject;
  bank.fov[2] &= ~(1u << 24);
  for (int k = 0; k < 127; k++) {
    if (k < 23 || k > 103) bank.span[k] = 0;
  }

  const Plan timing = plan(bench);
  const int64_t base = timing.base;
  std::vector<ScanSingle> singles;
  Table table;
  int64_t t = base + 500 * kNs;
  auto pair_at = [&](int link_a, uint32_t local_a, int link_b, uint32_t local_b, int64_t at,
                     uint32_t energy_a = 2044) {
    singles.push_back(single_at(link_a, local_a, at, energy_a));
    singles.push_back(single_at(link_b, local_b, at + 60));
  };

  // good pairs, energy window, dead crystal and pile-up
  pair_at(0, local_index(10, 3), 16, local_index(12, 5), t);
  t += 3 * kUs;
  pair_at(0, local_index(11, 3), 16, local_index(13, 5), t, 1200);
  t += 3 * kUs;
  pair_at(1, local_index(20, 4), 16, local_index(22, 6), t);
  CalibrationEntry dead;
  dead.dead = true;
  table[1 * 1024 + local_index(20, 4)] = dead;
  t += 3 * kUs;
  singles.push_back(single_at(2, local_index(30, 7), t, 2044, true));
  singles.push_back(single_at(16, local_index(31, 7), t + 70));
  t += 3 * kUs;

  // rejects: FOV (2, 24), radial (modules 0 and 1), span (rings 2 and 50)
  pair_at(2, local_index(15, 1), 24, local_index(16, 2), t);
  t += 3 * kUs;
  pair_at(0, local_index(15, 1), 1, local_index(16, 2), t);
  t += 3 * kUs;
  pair_at(0, local_index(2, 1), 16, local_index(50, 2), t);
  t += 3 * kUs;

  // a take-all group of 17 in calibrated order, then an opener whose delayed window holds 17
  for (int i = 0; i < 17; i++) {
    singles.push_back(single_at(i, local_index(3 + 3 * i, i % 16), t + 12 * i));
  }
  int64_t opener = t + 64000 - 50;
  singles.push_back(single_at(16, local_index(40, 9), opener));
  singles.push_back(single_at(24, local_index(41, 9), opener + 90));
  t += 4 * kUs;

  // 720 singles 107 LSB apart, so each delayed window sits about 600 singles back
  const int64_t dense = t;
  for (int i = 0; i < 720; i++) {
    int link = i % 16;
    singles.push_back(single_at(link, local_index((i * 7) % 64, (i * 3) % 16), dense + 107 * i));
  }
  t = dense + 720 * 107 + 3 * kUs;
  pair_at(0, local_index(10, 4), 16, local_index(12, 6), t);

  std::stable_sort(singles.begin(), singles.end(), [](const ScanSingle& a, const ScanSingle& b) {
    return a.raw_time < b.raw_time;
  });
  add_entries(table, singles);
  bench.write_active_bank(bank);
  load_table(bench, table);
  bench.setup_ring(kRingBase, kRingSize);
  bench.apb.write(regs::kIrqEnable, 0xFF);
  rewind(bench, timing);
  bench.set_link_enable(mask);
  std::vector<Beat> beats;
  for (const auto& single : singles) beats.push_back(beat_of(single));
  send(bench, beats);

  CheckOptions options;
  options.latency_target = false;
  bench.drain();
  bench.check(options);

  const fc::Counters& expected = bench.model->counters();
  std::string missing;
  for (unsigned index : {6u, 7u, 8u, 10u, 11u, 12u, 13u, 14u, 15u}) {
    if (!expected.global[index]) missing += " " + std::to_string(index);
  }
  if (!missing.empty()) fail("stimulus gives no count for COUNT[" + missing + " ]");
  char text[160];
  std::snprintf(text, sizeof text, " window=%u dead=%u pileup=%u over=%u/%u history=%u fov=%u radial=%u span=%u",
                bench.last_global[6], bench.last_global[7], bench.last_global[8], bench.last_global[10],
                bench.last_global[11], bench.last_global[12], bench.last_global[13],
                bench.last_global[14], bench.last_global[15]);
  return bench.summary + text;
}

// more than 16 singles within 8 ns whose time offsets reverse their order
std::string pipeline_reorder(const TestArgs& args) {
  Bench bench(args.seed + 101, 24);
  Build build = begin(bench);
  set_globals(bench, build, 128000);
  const uint32_t mask = 0x00FFFFFFu;
  for (auto& link : bench.h.links) link.skew = (link.link % 3) * 30 * kNs;
  fc::Bank bank = list_bank(fc::kKillAll);

  const Plan timing = plan(bench);
  const int64_t base = timing.base;
  std::vector<ScanSingle> singles;
  Table table;
  size_t dropped = 0;
  int64_t t = base + 1 * kUs;
  for (int burst : {3, 5}) {
    // offsets make calibrated times fall 10 LSB per single, except the 17th, which lands
    // second and so is not behind anything released
    std::vector<int64_t> calibrated;
    for (int i = 0; i < 16; i++) calibrated.push_back(200 - 10 * i);
    calibrated.push_back(195);
    for (int j = 0; j < burst; j++) calibrated.push_back(40 - 10 * j);
    for (size_t i = 0; i < calibrated.size(); i++) {
      int link = static_cast<int>(i);
      int64_t raw = t + 4 * static_cast<int64_t>(i);
      uint32_t local = local_index(5 + static_cast<int>(i) * 2, static_cast<int>(i) % 16);
      singles.push_back(single_at(link, local, raw));
      CalibrationEntry entry;
      entry.time_offset = static_cast<int>(t + calibrated[i] - raw);
      table[static_cast<uint32_t>(link) * 1024 + local] = entry;
    }
    dropped += static_cast<size_t>(burst);
    t += 4 * kUs;
  }
  bench.write_active_bank(bank);
  load_table(bench, table);
  bench.setup_ring(kRingBase, kRingSize);
  rewind(bench, timing);
  bench.set_link_enable(mask);
  std::vector<Beat> beats;
  for (const auto& single : singles) beats.push_back(beat_of(single));
  send(bench, beats);
  bench.drain();

  CheckOptions options;
  options.require_clean_model = false;
  options.skip_counters = {fc::kCntReorderDrop};
  bench.model->finish();
  const fc::Warnings& warnings = bench.model->warnings();
  if (warnings.late_ambiguous || warnings.epoch_ambiguous || warnings.history_near_limit ||
      warnings.unwritten_table_entries) {
    fail("reorder stimulus outside what the model can predict");
  }
  bench.check(options);
  expect_equal(bench.last_global[fc::kCntReorderDrop], dropped, "reorder overflow COUNT[9]");
  return " reorder=" + std::to_string(dropped);
}

std::string test_errors_pipeline(const TestArgs& args) {
  std::string failures, summary;
  try {
    summary = pipeline_main(args);
  } catch (const TestFailure& failure) {
    failures = failure.what();
  }
  try {
    std::string reorder = pipeline_reorder(args);
    summary += ";" + reorder;
    if (!failures.empty()) failures += " (reorder part passed:" + reorder + ")";
  } catch (const TestFailure& failure) {
    failures += std::string(failures.empty() ? "" : "; ") + "reorder: " + failure.what();
  }
  if (!failures.empty()) fail(failures);
  return summary;
}

// triples in the prompt and the delayed window under each policy

struct TripleCase {
  std::vector<int64_t> prompt;   // from the opener
  std::vector<int64_t> delayed;  // from t0 - D
  std::vector<uint32_t> prompt_energy;
  std::vector<uint32_t> delayed_energy;
};

using CrystalPairs = std::multiset<std::pair<uint32_t, uint32_t>>;

std::pair<uint32_t, uint32_t> unordered(uint32_t a, uint32_t b) { return {std::min(a, b), std::max(a, b)}; }

// the index of the highest energy, the earlier one of equal energies
size_t highest(const std::vector<uint32_t>& energy, size_t skip = SIZE_MAX) {
  size_t best = SIZE_MAX;
  for (size_t i = 0; i < energy.size(); i++) {
    if (i != skip && (best == SIZE_MAX || energy[i] > energy[best])) best = i;
  }
  return best;
}

CrystalPairs expected_prompts(unsigned policy, const std::vector<uint32_t>& crystals,
                              const std::vector<uint32_t>& energy) {
  CrystalPairs pairs;
  if (crystals.size() == 2 || (crystals.size() > 2 && policy == fc::kTakeAll)) {
    for (size_t i = 0; i < crystals.size(); i++)
      for (size_t j = i + 1; j < crystals.size(); j++) pairs.insert(unordered(crystals[i], crystals[j]));
  } else if (crystals.size() > 2 && policy == fc::kHighestEnergy) {
    size_t first = highest(energy);
    pairs.insert(unordered(crystals[first], crystals[highest(energy, first)]));
  }
  return pairs;
}

CrystalPairs expected_delayeds(unsigned policy, const TripleCase& c, const std::vector<uint32_t>& prompt,
                               const std::vector<uint32_t>& delayed) {
  CrystalPairs pairs;
  if (delayed.empty()) return pairs;
  if (policy == fc::kKillAll) {
    if (delayed.size() == 1) pairs.insert(unordered(prompt[0], delayed[0]));
  } else if (policy == fc::kHighestEnergy) {
    pairs.insert(unordered(prompt[0], delayed[highest(c.delayed_energy)]));
  } else {
    for (size_t d = 0; d < delayed.size(); d++) {
      pairs.insert(unordered(prompt[0], delayed[d]));
      for (size_t m = 1; m < prompt.size(); m++) {
        if (c.prompt[m] < c.delayed[d]) pairs.insert(unordered(prompt[m], delayed[d]));
      }
    }
  }
  return pairs;
}

std::string test_triples(const TestArgs& args) {
  const TripleCase cases[] = {
      {{0}, {10, 60, 120}, {2044}, {2000, 2240, 2120}},
      {{0, 100}, {20, 90, 200}, {2044, 2010}, {2160, 2080, 2160}},
      {{0, 50, 150}, {30, 120, 240}, {2100, 2250, 2180}, {2020, 1990, 2300}},
      {{0, 70, 200}, {0, 128, 255}, {2200, 2200, 2100}, {2400, 2400, 2400}},
      {{0, 40, 80}, {}, {1990, 2080, 2080}, {}},
      {{0, 30}, {5}, {2044, 2044}, {2044}},
  };
  std::string summary;
  for (unsigned policy : {fc::kTakeAll, fc::kKillAll, fc::kHighestEnergy}) {
    Bench bench(args.seed + 7 * policy, 16);
    Build build = begin(bench);
    set_globals(bench, build, 128000);
    fc::Bank bank = list_bank(policy);
    const int64_t delay = bank.delay;
    const int64_t window = bank.window;
    for (auto& link : bench.h.links) link.skew = (link.link % 4) * 100 * kNs;

    // every case 3 us apart, each single on a link of its own
    const Plan timing = plan(bench);
    std::vector<ScanSingle> singles;
    std::vector<std::vector<uint32_t>> prompt_crystals, delayed_crystals;
    int64_t t0 = timing.base + 2 * kUs;
    int n = 0;
    for (const TripleCase& c : cases) {
      std::vector<uint32_t> prompt, delayed;
      for (size_t i = 0; i < c.delayed.size(); i++, n++) {
        if (c.delayed[i] < 0 || c.delayed[i] >= window) fail("delayed member outside the window");
        singles.push_back(single_at(n % 32, local_index(5 + n % 50, n % 16), t0 - delay + c.delayed[i],
                                    c.delayed_energy[i]));
        delayed.push_back(singles.back().crystal());
      }
      for (size_t i = 0; i < c.prompt.size(); i++, n++) {
        singles.push_back(single_at(n % 32, local_index(5 + n % 50, n % 16), t0 + c.prompt[i], c.prompt_energy[i]));
        prompt.push_back(singles.back().crystal());
      }
      prompt_crystals.push_back(prompt);
      delayed_crystals.push_back(delayed);
      t0 += 3 * kUs;
    }
    std::stable_sort(singles.begin(), singles.end(),
                     [](const ScanSingle& a, const ScanSingle& b) { return a.raw_time < b.raw_time; });
    bench.write_active_bank(bank);
    Table table;
    add_entries(table, singles);
    load_table(bench, table);
    bench.setup_ring(kRingBase, kRingSize);
    bench.apb.write(regs::kIrqEnable, 0xFF);
    rewind(bench, timing);
    bench.set_link_enable(0xFFFFFFFFu);
    std::vector<Beat> beats;
    for (const auto& single : singles) beats.push_back(beat_of(single));
    send(bench, beats);
    bench.drain();
    bench.check();

    // the model against the rules worked out here, opener by opener
    const fc::Model& model = *bench.model;
    for (size_t k = 0; k < std::size(cases); k++) {
      CrystalPairs prompts, delayeds;
      for (const fc::Event& event : model.events()) {
        if (model.singles()[event.opener].crystal != prompt_crystals[k][0]) continue;
        (event.delayed ? delayeds : prompts).insert(unordered(event.crystal_a, event.crystal_b));
      }
      if (prompts != expected_prompts(policy, prompt_crystals[k], cases[k].prompt_energy) ||
          delayeds != expected_delayeds(policy, cases[k], prompt_crystals[k], delayed_crystals[k])) {
        fail("policy " + std::to_string(policy) + " case " + std::to_string(k) +
             ": the model gives other events than the policy rules");
      }
    }
    summary += " policy " + std::to_string(policy) + ": prompts=" + std::to_string(bench.last_global[fc::kCntPrompts]) +
               " delayeds=" + std::to_string(bench.last_global[fc::kCntDelayeds]);
  }
  return summary;
}

// AXI error responses

std::string test_errors_axi(const TestArgs& args) {
  Bench bench(args.seed, 8);
  Build build = begin(bench);
  if (!build.hist) fail("errors_axi needs the histogrammer");
  set_globals(bench, build, 128000);
  const uint32_t mask = spread_mask(8);
  const uint32_t ring_size = 4096;
  auto singles = bench.generator.generate(scan_config(100, 14, mask), 0);

  fc::Bank first = hist_bank();
  fc::Bank second = first;
  second.hist_prompt_base += 0x4000000;
  second.hist_delayed_base += 0x4000000;
  bench.write_active_bank(first);
  bench.load_table(singles);
  bench.write_shadow_bank(second);
  bench.setup_ring(kRingBase, ring_size);
  bench.apb.write(regs::kIrqEnable, 0xFF);
  bench.set_skews(600 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  uint64_t cut = static_cast<uint64_t>(start + 7 * kUs) & kTimeMask;
  const uint32_t flags = regs::kArmNewFrame | regs::kArmGate;

  // a trial run places the first marker and the busiest histogram lines
  auto entries = bench.generator.table_for(singles);
  auto trial = trial_model(bench, singles, mask, build, [&](fc::Model& model) {
    model.set_bank(fc::kActive, first);
    for (const auto& [crystal, entry] : entries) model.set_table(fc::kActive, crystal, entry);
    model.set_bank(fc::kShadow, second);
    model.arm_switch(cut, false, true, true, 6);
  });
  long marker = -1;
  for (size_t i = 0; i < trial->records().size(); i++) {
    if (trial->records()[i].kind >= fc::kRecFrame) {
      marker = static_cast<long>(i);
      break;
    }
  }
  if (marker < 0) fail("trial run has no marker");
  auto slot_beat = [&](size_t index) { return kRingBase + ((8 * index) % ring_size & ~uint64_t{31}); };
  uint64_t marker_beat = slot_beat(static_cast<size_t>(marker));
  uint64_t event_beat = slot_beat(static_cast<size_t>(marker) / 2);
  if (event_beat == marker_beat) event_beat = slot_beat(static_cast<size_t>(marker) + 64);

  std::map<uint64_t, unsigned> line_counts;
  for (const auto& [addr, value] : trial->hist()) line_counts[addr & ~uint64_t{31}] += value;
  std::vector<std::pair<unsigned, uint64_t>> busiest;
  for (const auto& [line, count] : line_counts) busiest.push_back({count, line});
  std::sort(busiest.rbegin(), busiest.rend());
  if (busiest.size() < 4) fail("trial run fills fewer than four histogram lines");
  const uint64_t fill_decerr = busiest[0].second, fill_slverr = busiest[1].second,
                 write_slverr = busiest[2].second, write_decerr = busiest[3].second;

  auto& ranges = bench.h.memory.error_ranges;
  ranges.push_back({marker_beat, marker_beat + 32, 3, true, false});
  ranges.push_back({event_beat, event_beat + 32, 2, true, false});
  ranges.push_back({fill_decerr, fill_decerr + 32, 3, false, true});
  ranges.push_back({fill_slverr, fill_slverr + 32, 2, false, true});
  ranges.push_back({write_slverr, write_slverr + 32, 2, true, false});
  ranges.push_back({write_decerr, write_decerr + 32, 3, true, false});
  const std::set<uint64_t> error_lines = {fill_decerr, fill_slverr, write_slverr, write_decerr};

  bench.arm_switch(cut, flags, 6);
  bench.queue(singles);
  bench.drain();

  CheckOptions options;
  options.records = false;
  options.hist = false;
  options.latency_target = false;
  options.extra_counters = {{fc::kCntRecordsDrop, 0}};
  bench.check(options);

  // list mode: markers in place, and between markers the written records are the expected ones
  // less those on failed beats, prompts and delayeds each in order
  const auto& expected = bench.model->records();
  const auto& records = bench.reader.records;
  expect_equal(records.size(), expected.size(), "published records");
  size_t lost_events = 0;
  bool lost_marker = false;
  size_t segment_start = 0;
  for (size_t i = 0; i <= records.size(); i++) {
    bool boundary = i == records.size() || expected[i].kind >= fc::kRecFrame;
    if (!boundary) continue;
    if (i < records.size()) {
      if (records[i].write_error) {
        lost_marker = true;
      } else if ((records[i].data & ~kLapBit) != expected[i].word) {
        fail("record " + std::to_string(i) + " is " + fc::record_string(records[i].data) +
             ", expected the marker " + fc::record_string(expected[i].word));
      }
    }
    for (int kind : {fc::kRecPrompt, fc::kRecDelayed}) {
      std::vector<uint64_t> wanted;
      for (size_t j = segment_start; j < i; j++) {
        if (expected[j].kind == kind) wanted.push_back(expected[j].word);
      }
      size_t next = 0;
      for (size_t j = segment_start; j < i; j++) {
        if (records[j].write_error) continue;
        uint64_t word = records[j].data & ~kLapBit;
        if (static_cast<int>(word >> 62) != kind) continue;
        while (next < wanted.size() && wanted[next] != word) next++;
        if (next == wanted.size()) {
          fail("record " + std::to_string(j) + " " + fc::record_string(word) +
               " is not in the expected order of its kind");
        }
        next++;
      }
    }
    for (size_t j = segment_start; j < i; j++) lost_events += records[j].write_error;
    segment_start = i + 1;
  }
  if (!lost_marker) fail("the marker beat did not receive its error response");
  if (!lost_events) fail("no event record fell on an error beat");

  // histogram, where the failed lines account exactly for the lost increments
  uint64_t lost_increments = 0;
  for (const auto& [addr, value] : bench.model->hist()) {
    uint16_t actual = bench.h.memory.read_u16(addr);
    if (error_lines.count(addr & ~uint64_t{31})) {
      if (actual > value) fail("histogram count at " + hex(addr) + " above the model on a failed line");
      lost_increments += value - actual;
    } else if (actual != value) {
      fail("histogram count at " + hex(addr) + " is " + std::to_string(actual) + ", expected " +
           std::to_string(value));
    }
  }
  for (const auto& [line_addr, line] : bench.h.memory.lines()) {
    bool inside = false;
    for (const auto& [region, size] : bench.hist_regions) inside |= line_addr >= region && line_addr < region + size;
    if (!inside) continue;
    for (int i = 0; i < 32; i += 2) {
      uint64_t addr = line_addr + i;
      if ((line[i] | line[i + 1]) && !bench.model->hist().count(addr)) {
        fail("histogram count at " + hex(addr) + " that the model has not");
      }
    }
  }
  const auto& counters = bench.last_global;
  if (!lost_increments) fail("no histogram increment was lost on the failed lines");
  expect_equal(counters[fc::kCntRecordsLost], lost_events, "COUNT[20] records lost");
  expect_equal(counters[fc::kCntHistLost], lost_increments, "COUNT[23] increments lost");
  expect_equal(counters[fc::kCntAxiError], bench.h.memory.error_responses, "COUNT[24] AXI errors");

  uint64_t error_addr = bench.apb.read(regs::kErrorAddrLo) |
                        (static_cast<uint64_t>(bench.apb.read(regs::kErrorAddrHi) & 0xFF) << 32);
  uint32_t info = bench.apb.read(regs::kErrorInfo);
  const AxiMemory& memory = bench.h.memory;
  uint32_t expected_info = memory.last_error_id | static_cast<uint32_t>(memory.last_error_resp) << 8 |
                           (memory.last_error_read ? 1u << 12 : 0u);
  if (error_addr != memory.last_error_addr || info != expected_info) {
    fail("ERROR_* show " + hex(error_addr) + " info " + hex(info) + ", last error was " +
         hex(memory.last_error_addr) + " info " + hex(expected_info));
  }
  uint32_t raw = bench.apb.read(regs::kIrqRaw);
  if (!(raw >> regs::kIrqAxiError & 1)) fail("AXI error interrupt not raised");
  if (!(raw >> regs::kIrqMarkerLost & 1)) fail("marker-lost interrupt not raised");
  if (bench.apb.read(regs::kStatus) & regs::kStatusBusy) fail("switch never completed");
  char text[96];
  std::snprintf(text, sizeof text, " records lost=%zu increments lost=%llu errors=%llu", lost_events,
                static_cast<unsigned long long>(lost_increments),
                static_cast<unsigned long long>(memory.error_responses));
  return bench.summary + text;
}

// snapshots taken while the counters move

std::string test_counters_snapshot(const TestArgs& args) {
  Bench bench(args.seed, 32);
  Build build = begin(bench);
  set_globals(bench, build, 128000);
  const uint32_t mask = 0xFFFFFFFFu;
  auto singles = bench.generator.generate(scan_config(340, 12, mask), 0);
  fc::Bank bank = hist_bank();
  bank.control = 0x300;
  bench.write_active_bank(bank);
  bench.load_table(singles);
  bench.setup_ring(kRingBase, kRingSize);
  bench.set_skews(1500 * kNs);
  bench.set_link_enable(mask);
  shift_times(singles, bench.scan_start());
  bench.queue(singles);

  // singles accepted per link up to a cycle, from the beat log
  auto accepted_by = [&bench](uint64_t cycle, int link) {
    uint64_t count = 0;
    for (const auto& beat : bench.h.beat_log) {
      if (beat.cycle > cycle) break;
      if (beat.link == link && !beat.heartbeat && ((beat.data >> 62) & 3) == 0) count++;
    }
    return count;
  };

  std::vector<uint32_t> previous(fc::kNumCounters, 0);
  std::vector<uint32_t> previous_singles(32, 0);
  int snapshots = 0;
  int64_t end = singles.back().raw_time;
  while (bench.h.now_time() < end + bench.max_skew()) {
    bench.run(120);
    uint64_t at = snapshot_cycle(bench);
    snapshots++;
    for (unsigned i = 0; i < fc::kNumCounters; i++) {
      if (bench.last_global[i] < previous[i]) fail("COUNT[" + std::to_string(i) + "] went down");
    }
    previous = bench.last_global;

    // a snapshot holds every single accepted a few cycles before it and none after
    for (int link = 0; link < 32; link += 5) {
      uint64_t upper = accepted_by(at, link);
      uint64_t lower = accepted_by(at >= 32 ? at - 32 : 0, link);
      uint32_t value = bench.last_link_singles[link];
      if (value < previous_singles[link]) fail("LINK_SINGLES went down");
      previous_singles[link] = value;
      if (value > upper || value < lower) {
        fail("LINK_SINGLES[" + std::to_string(link) + "] snapshot at cycle " + std::to_string(at) +
             " is " + std::to_string(value) + ", singles accepted " + std::to_string(lower) +
             " to " + std::to_string(upper));
      }
    }

    // the copies hold still while counting goes on
    bench.run(50);
    for (unsigned i : {5u, 16u, 18u}) {
      uint32_t again = bench.apb.read(regs::kCount + 4 * i);
      if (again != bench.last_global[i]) fail("COUNT[" + std::to_string(i) + "] changed without a snapshot");
    }
    uint32_t merged_total = 0;
    for (uint32_t value : bench.last_link_singles) merged_total += value;
    if (bench.last_global[fc::kCntMerged] > merged_total) {
      fail("snapshot shows more singles out of the merge than accepted at the links");
    }
  }
  bench.drain();
  bench.check();
  return bench.summary + " snapshots=" + std::to_string(snapshots);
}

// interrupt registers

std::string test_irq_regs(const TestArgs& args) {
  Bench bench(args.seed, 2);
  Build build = begin(bench);
  set_globals(bench, build, 128000);
  auto& apb = bench.apb;
  expect_equal(apb.read(regs::kIrqRaw), 0, "IRQ_RAW after reset");
  expect_equal(apb.read(regs::kIrqEnable), 0, "IRQ_ENABLE after reset");
  expect_equal(apb.read(regs::kIrqStatus), 0, "IRQ_STATUS after reset");
  if (bench.h.irq) fail("irq_o high after reset");
  apb.write(regs::kIrqEnable, 0xFFFFFFFFu);
  expect_equal(apb.read(regs::kIrqEnable), 0xFF, "IRQ_ENABLE reserved bits");
  apb.write(regs::kIrqEnable, 0);
  apb.write_refused(regs::kIrqRaw, 0xFF);

  const Plan timing = plan(bench);
  const int64_t base = timing.base;
  std::vector<ScanSingle> singles;
  for (int i = 0; i < 40; i++) {
    singles.push_back(single_at(0, local_index(10 + i % 20, i % 16), base + (300 + 200 * i) * kNs));
    singles.push_back(single_at(16, local_index(12 + i % 20, (i * 3) % 16), base + (300 + 200 * i) * kNs + 50));
  }
  bench.write_active_bank(list_bank());
  Table table;
  add_entries(table, singles);
  load_table(bench, table);
  bench.setup_ring(kRingBase, 512);
  apb.write(regs::kRingLevel, 64);
  bench.reader.hold = true;
  for (auto& link : bench.h.links) link.skew = 0;
  rewind(bench, timing);
  bench.set_link_enable(1u << 0 | 1u << 16);
  std::vector<Beat> beats;
  for (const auto& single : singles) beats.push_back(beat_of(single));
  beats.push_back({0, base + 1000 * kNs + 7, uint64_t{2} << 62});
  send(bench, beats);

  // an edge source, pending but not enabled, then enabled, then cleared
  run_until(bench, base + 2500 * kNs);
  uint32_t raw = apb.read(regs::kIrqRaw);
  if (!(raw >> regs::kIrqLinkError & 1)) fail("link-error source not set");
  expect_equal(apb.read(regs::kIrqStatus), 0, "IRQ_STATUS with nothing enabled");
  bench.run(2);
  if (bench.h.irq) fail("irq_o high with nothing enabled");
  apb.write(regs::kIrqEnable, 1u << regs::kIrqLinkError);
  bench.run(2);
  if (!bench.h.irq) fail("irq_o low with a pending enabled source");
  expect_equal(apb.read(regs::kIrqStatus), 1u << regs::kIrqLinkError, "IRQ_STATUS enabled");
  apb.write(regs::kIrqStatus, 0);
  if (!(apb.read(regs::kIrqRaw) >> regs::kIrqLinkError & 1)) fail("a W1C of zero cleared a bit");
  apb.write(regs::kIrqStatus, ~(1u << regs::kIrqLinkError));
  if (!(apb.read(regs::kIrqRaw) >> regs::kIrqLinkError & 1)) fail("a W1C of other bits cleared the link-error bit");
  apb.write(regs::kIrqStatus, 1u << regs::kIrqLinkError);
  bench.run(2);
  if (apb.read(regs::kIrqRaw) >> regs::kIrqLinkError & 1) fail("W1C did not clear the link-error bit");
  if (bench.h.irq) fail("irq_o high after the clear");

  // the level source holds while the held ring stays above its level, so every clear meets a set
  run_until(bench, base + 9000 * kNs);
  bench.reader.poll();
  if (bench.reader.records.size() < 8) fail("ring level not reached by the stimulus");
  raw = apb.read(regs::kIrqRaw);
  if (!(raw >> regs::kIrqRingLevel & 1)) fail("ring-level source not set");
  for (int trial = 0; trial < 6; trial++) {
    apb.write(regs::kIrqStatus, 1u << regs::kIrqRingLevel);
    bench.run(trial);
    if (!(apb.read(regs::kIrqRaw) >> regs::kIrqRingLevel & 1)) {
      fail("ring-level bit stayed clear while its condition holds");
    }
  }
  apb.write(regs::kIrqEnable, 1u << regs::kIrqRingLevel | 1u << regs::kIrqRingFull);
  check_irq_pins(bench);

  // once the ring is read the level condition ends, and a clear then holds
  bench.reader.hold = false;
  bench.reader.poll();
  bench.run(20);
  apb.write(regs::kIrqStatus, 1u << regs::kIrqRingLevel);
  bench.run(4);
  if (apb.read(regs::kIrqRaw) >> regs::kIrqRingLevel & 1) fail("ring-level bit set after the ring was read");

  // every source enabled
  apb.write(regs::kIrqEnable, 0xFF);
  check_irq_pins(bench);
  bench.drain();
  CheckOptions options;
  options.status = false;
  bench.check(options);
  check_irq_pins(bench);
  apb.write(regs::kIrqStatus, 0xFF);
  bench.run(4);
  raw = apb.read(regs::kIrqRaw);
  if (raw & ~(1u << regs::kIrqRingLevel)) fail("IRQ_RAW " + hex(raw) + " after clearing every bit");
  check_irq_pins(bench);
  return bench.summary;
}

// register map

struct RegisterCase {
  uint16_t addr;
  uint32_t reset;
  uint32_t mask;
  uint32_t legal;
};

std::string test_csr_access(const TestArgs& args) {
  Bench bench(args.seed, 2);
  Build build = begin(bench);
  auto& apb = bench.apb;

  // value mismatches are gathered so that one run reports all of them
  std::vector<std::string> findings;
  auto expect = [&findings](uint64_t got, uint64_t wanted, const std::string& what) {
    if (got != wanted) findings.push_back(what + " is " + hex(got) + ", expected " + hex(wanted));
  };

  // global reset values and read-only registers
  const std::pair<uint16_t, uint32_t> read_only[] = {
      {regs::kId, regs::kIdValue}, {regs::kStatus, 0}, {regs::kCutTimeLo, 0}, {regs::kCutTimeHi, 0},
      {regs::kRingWrite, 0},       {regs::kIrqRaw, 0}, {regs::kErrorAddrLo, 0},
      {regs::kErrorAddrHi, 0},     {regs::kErrorInfo, 0}};
  for (const auto& [addr, value] : read_only) {
    expect(apb.read(addr), value, "reset value at " + hex(addr));
    apb.write_refused(addr, 0xA5A5A5A5u);
    expect(apb.read(addr), value, "value after a refused write at " + hex(addr));
  }
  uint32_t build_value = apb.read(regs::kBuild);
  apb.write_refused(regs::kBuild, 0);
  expect(apb.read(regs::kBuild), build_value, "BUILD after a refused write");
  expect(build_value & ~0x3FFu, 0, "BUILD reserved bits");
  for (unsigned i = 0; i < fc::kNumCounters; i++) {
    expect(apb.read(regs::kCount + 4 * i), 0, "COUNT[" + std::to_string(i) + "] after reset");
  }
  apb.write_refused(regs::kCount, 1);
  for (int n = 0; n < build.links; n++) {
    expect(apb.read(regs::kLinkSingles + 4 * n), 0, "LINK_SINGLES after reset");
    expect(apb.read(regs::kLinkLoss + 4 * n), 0, "LINK_LOSS after reset");
  }
  apb.write_refused(regs::kLinkSingles, 1);
  apb.write_refused(regs::kLinkLoss + 4, 1);

  // read-write registers: reset value, reserved bits read as zero
  const RegisterCase globals[] = {
      {regs::kLinkEnable, 0, 0xFFFFFFFFu, 0},       {regs::kSkew, 128000, 0xFFFFF, 100000},
      {regs::kFlush, 64, 0xFFFF, 200},              {regs::kHistAge, 43, 0xFFFF, 77},
      {regs::kSwitchTimeLo, 0, 0xFFFFFFFFu, 0x12345678}, {regs::kSwitchTimeHi, 0, 0xFFFF, 0x4321},
      {regs::kSwitchNumber, 0, 0xFFF, 0xABC},       {regs::kRingBaseLo, 0, 0xFFFFFFE0u, 0x12345660},
      {regs::kRingBaseHi, 0, 0xFF, 0x5A},           {regs::kRingSize, 0, 0x7FFFFFE0u, 0x10000},
      {regs::kRingLevel, 0, 0x7FFFFFF8u, 0x800},    {regs::kTableAddr, 0, 0xFFFF, 0x1234},
      {regs::kIrqEnable, 0, 0xFF, 0x5A}};
  for (const RegisterCase& reg : globals) {
    expect(apb.read(reg.addr), reg.reset, "reset value at " + hex(reg.addr));
    if (reg.addr == regs::kLinkEnable) continue;
    apb.write(reg.addr, reg.legal | ~reg.mask);
    expect(apb.read(reg.addr), reg.legal, "reserved bits at " + hex(reg.addr));
  }
  expect(apb.read(regs::kRingRead), 0, "RING_READ after reset");

  // byte strobes on a global and a bank register
  apb.write(regs::kSwitchTimeLo, 0x11223344);
  for (int lane = 0; lane < 4; lane++) {
    ApbResult result = apb.transfer(true, regs::kSwitchTimeLo, 0xA0B0C0D0u, static_cast<uint8_t>(1 << lane));
    if (result.error) fail("strobed write refused");
  }
  expect(apb.read(regs::kSwitchTimeLo), 0xA0B0C0D0u, "SWITCH_TIME_LO after lane writes");
  apb.transfer(true, regs::kSwitchTimeLo, 0x55667788, 0x6);
  expect(apb.read(regs::kSwitchTimeLo), 0xA06677D0u, "SWITCH_TIME_LO after a two-lane write");
  apb.transfer(true, regs::kSwitchTimeLo, 0, 0);
  expect(apb.read(regs::kSwitchTimeLo), 0xA06677D0u, "SWITCH_TIME_LO after an empty-strobe write");

  // unmapped addresses, read and written
  const uint16_t unmapped[] = {0x01C, 0x038, 0x058, 0x06C, 0x08C, 0x09C, 0x0F8, 0x168,
                               0x280, 0x380, 0x400, 0x0FFC, 0x103C, 0x1080, 0x13FC, 0x1400,
                               0x203C, 0x23FC, 0x3000, 0x8000, 0xFFFC};
  for (uint16_t addr : unmapped) {
    if (!apb.transfer(false, addr, 0).error) fail("read of unmapped " + hex(addr) + " not refused");
    if (!apb.transfer(true, addr, 0xFFFFFFFFu).error) fail("write of unmapped " + hex(addr) + " not refused");
  }
  expect(apb.read(regs::kSkew), 100000, "SKEW after unmapped writes");

  // address bits 1:0 are ignored
  ApbResult offset_read = apb.transfer(false, regs::kSkew | 3, 0);
  expect(offset_read.error, 0, "pslverr of a SKEW read at byte offset 3");
  expect(offset_read.data, 100000, "SKEW read at byte offset 3");
  ApbResult offset_write = apb.transfer(true, regs::kFlush | 2, 300);
  expect(offset_write.error, 0, "pslverr of a FLUSH write at byte offset 2");
  expect(apb.read(regs::kFlush), 300, "FLUSH written at byte offset 2");

  // bank windows: reset values in both, reserved bits, strobes
  const RegisterCase bank_regs[] = {
      {regs::kBankWindow, 256, 0x3FF, 300},        {regs::kBankDelay, 6400, 0x1FFFF, 12345},
      {regs::kBankControl, 0x300, 0xF13, 0xA12},   {regs::kBankRadial, 128, 0x1FF, 200},
      {regs::kBankTofHalf, 0, 0xFFF, 0x5A5},       {regs::kBankTofRecip, 0, 0xFFFF, 0x1234},
      {regs::kBankTofBins, 1, 0x3F, 17},           {regs::kBankHistPromptHi, 0, 0xFF, 0x12},
      {regs::kBankHistDelayedHi, 0, 0xFF, 0x34},   {regs::kBankHistPromptLo, 0, 0xFFFFFFFFu, 0x89ABCDE0},
      {regs::kBankStridePlane, 0, 0xFFFFFFFFu, 0x100000}, {regs::kBankFov + 4 * 7, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x0F0F0F0F},
      {regs::kBankSpan + 4 * 63, 0x80000000u, 0x801F1FFFu, 0x80051234u}};
  for (uint16_t window : {regs::kShadowBank, regs::kActiveBank}) {
    for (const RegisterCase& reg : bank_regs) {
      uint16_t addr = static_cast<uint16_t>(window + reg.addr);
      expect(apb.read(addr), reg.reset, "reset value at " + hex(addr));
      apb.write(addr, reg.legal | ~reg.mask);
      expect(apb.read(addr), reg.legal, "reserved bits at " + hex(addr));
    }
  }
  for (int r = 0; r < 32; r++) {
    if (r != 7) expect(apb.read(regs::kActiveBank + regs::kBankFov + 4 * r), 0xFFFFFFFFu, "FOV reset");
  }
  for (int k = 0; k < 127; k += 9) {
    if (k != 63) expect(apb.read(regs::kShadowBank + regs::kBankSpan + 4 * k), 0x80000000u, "SPAN reset");
  }
  apb.transfer(true, regs::kShadowBank + regs::kBankDelay, 0x0001FF00u, 0x4);
  expect(apb.read(regs::kShadowBank + regs::kBankDelay), (12345 & 0xFF00FFFF) | 0x10000, "DELAY after a lane write");
  expect(apb.read(regs::kActiveBank + regs::kBankDelay), 12345, "active DELAY after a shadow write");

  // table access with auto-increment, read back and wrap
  std::map<uint32_t, uint64_t> written;
  apb.write(regs::kTableAddr, 100);
  for (uint32_t i = 0; i < 4; i++) {
    uint64_t entry = 0x0123456789ABCDEFull ^ (uint64_t{i} * 0x1111111111111111ull);
    apb.write(regs::kTableDataLo, static_cast<uint32_t>(entry));
    apb.write(regs::kTableDataHi, static_cast<uint32_t>(entry >> 32));
    written[100 + i] = entry;
  }
  expect(apb.read(regs::kTableAddr), 104, "TABLE_ADDR after four entry writes");
  apb.write(regs::kTableAddr, 100);
  for (uint32_t i = 0; i < 4; i++) {
    uint32_t low = apb.read(regs::kTableDataLo);
    expect(apb.read(regs::kTableAddr), 100 + i, "TABLE_ADDR after a low-word read");
    uint32_t high = apb.read(regs::kTableDataHi);
    uint64_t entry = uint64_t{high} << 32 | low;
    expect(entry, written[100 + i], "table entry " + std::to_string(100 + i));
  }
  expect(apb.read(regs::kTableAddr), 104, "TABLE_ADDR after four entry reads");
  apb.write(regs::kTableAddr, 0x8000 | 0x7FFF);
  apb.write(regs::kTableDataLo, 0xCAFEF00D);
  apb.write(regs::kTableDataHi, 0x00000123);
  expect(apb.read(regs::kTableAddr), 0x8000, "TABLE_ADDR wrap keeps the bank select");
  apb.write(regs::kTableAddr, 0x8000 | 0x7FFF);
  expect(apb.read(regs::kTableDataLo), 0xCAFEF00D, "active table low word");
  expect(apb.read(regs::kTableDataHi), 0x00000123, "active table high word");
  apb.write(regs::kTableAddr, 0x7FFF);
  uint32_t inactive_low = apb.read(regs::kTableDataLo);
  (void)inactive_low;
  apb.read(regs::kTableDataHi);
  expect(apb.read(regs::kTableAddr), 0, "TABLE_ADDR wrap in the inactive bank");

  // a link enabled: the active bank refuses, the shadow and both table banks accept
  apb.write(regs::kLinkEnable, 1u << 3);
  apb.write_refused(regs::kActiveBank + regs::kBankWindow, 320);
  expect(apb.read(regs::kActiveBank + regs::kBankWindow), 300, "active WINDOW after a refused write");
  apb.write(regs::kShadowBank + regs::kBankWindow, 320);
  apb.write(regs::kTableAddr, 0x8000 | 200);
  apb.write(regs::kTableDataLo, 0x01020304);
  apb.write(regs::kTableDataHi, 0x00050607);
  expect(apb.read(regs::kTableAddr), 0x8000 | 201, "TABLE_ADDR after an active entry write");
  apb.write(regs::kTableAddr, 0x8000 | 200);
  uint32_t active_low = apb.read(regs::kTableDataLo);
  uint32_t active_high = apb.read(regs::kTableDataHi);
  expect(uint64_t{active_high} << 32 | active_low, 0x0005060701020304ull, "active entry 200 with a link enabled");
  apb.write(regs::kTableAddr, 200);
  apb.write(regs::kTableDataLo, 5);
  apb.write(regs::kTableDataHi, 6);
  apb.write(regs::kLinkEnable, 0);

  // write-only registers read as zero
  for (uint16_t addr : {regs::kSwitchArm, regs::kSwitchCancel, regs::kSnapshot}) {
    expect(apb.transfer(false, addr, 0).data, 0, "read of write-only " + hex(addr));
  }

  // an armed switch that cannot fire without traffic: busy refusals, then reset cancels it
  apb.write(regs::kSwitchTimeLo, 0x1000);
  apb.write(regs::kSwitchTimeHi, 0x10);
  apb.write(regs::kSwitchArm, regs::kArmTableSwap | regs::kArmNewFrame);
  bench.run(8);
  uint32_t status = apb.read(regs::kStatus);
  expect(status & (regs::kStatusArmed | regs::kStatusBusy), regs::kStatusArmed | regs::kStatusBusy,
               "STATUS armed and busy");
  apb.write_refused(regs::kSwitchArm, regs::kArmGate);
  apb.write_refused(regs::kShadowBank + regs::kBankWindow, 384);
  apb.write_refused(regs::kActiveBank + regs::kBankWindow, 384);
  expect(apb.read(regs::kShadowBank + regs::kBankWindow), 320, "shadow WINDOW while busy");
  apb.write(regs::kTableAddr, 300);
  apb.write_refused(regs::kTableDataHi, 7);
  if (!apb.transfer(false, regs::kTableDataLo, 0).error) fail("inactive table read accepted while busy");
  apb.write(regs::kTableAddr, 0x8000 | 300);
  apb.write_refused(regs::kTableDataHi, 7);
  expect(apb.read(regs::kTableAddr), 0x8000 | 300, "TABLE_ADDR after refused accesses while busy");
  apb.write(regs::kSkew, 128000);

  bench.h.reset(8);
  expect(apb.read(regs::kStatus), 0, "STATUS after reset");
  apb.write(regs::kShadowBank + regs::kBankWindow, 384);
  expect(apb.read(regs::kActiveBank + regs::kBankWindow), 256, "active WINDOW after reset");
  expect(apb.read(regs::kSwitchTimeLo), 0, "SWITCH_TIME_LO after reset");
  apb.write(regs::kTableAddr, 100);
  uint32_t low = apb.read(regs::kTableDataLo);
  uint32_t high = apb.read(regs::kTableDataHi);
  expect(uint64_t{high} << 32 | low, written[100], "table entry kept across reset");
  if (!findings.empty()) {
    std::string text = std::to_string(findings.size()) + " mismatches: " + findings[0];
    for (size_t i = 1; i < findings.size() && i < 6; i++) text += "; " + findings[i];
    fail(text);
  }
  return "register map checked";
}

// reset in mid-traffic

std::string test_reset_mid_all(const TestArgs& args) {
  Bench bench(args.seed, 32);
  Build build = begin(bench);
  set_globals(bench, build, 128000);
  const uint32_t mask = spread_mask(16);
  auto first = bench.generator.generate(scan_config(200, 14, mask), 0);
  auto second = bench.generator.generate(scan_config(100, 8, mask), 0);
  std::vector<ScanSingle> both = first;
  both.insert(both.end(), second.begin(), second.end());
  fc::Bank bank = hist_bank();
  fc::Bank next = bank;
  next.hist_prompt_base += 0x4000000;
  next.hist_delayed_base += 0x4000000;
  bench.write_active_bank(bank);
  bench.load_table(both);
  bench.write_shadow_bank(next);
  bench.setup_ring(kRingBase, kRingSize);
  bench.apb.write(regs::kIrqEnable, 0xFF);
  bench.set_skews(1000 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(first, start);
  bench.queue(first);
  bench.arm_switch(static_cast<uint64_t>(start + 4 * kUs) & kTimeMask, regs::kArmNewFrame, 2);

  // wait for the switch to fire and the frame drain to be under way with AXI outstanding
  bool fired = false;
  for (int poll = 0; poll < 4000; poll++) {
    bench.run(8);
    uint32_t status = bench.apb.read(regs::kStatus);
    fired = !(status & regs::kStatusArmed) && (status & regs::kStatusBusy);
    if (fired && !bench.h.memory.idle()) break;
  }
  if (!fired) fail("the switch did not fire before the reset");
  bench.run(40);
  bool axi_busy = !bench.h.memory.idle();
  uint32_t busy_status = bench.apb.read(regs::kStatus);

  // reset with beats offered on every link and an APB write pending through the release
  bench.h.rst_n = false;
  bench.h.cycles_since_release = 0;
  bench.h.memory.clear();
  bench.reader.size = 0;
  bench.reader.records.clear();
  bench.h.apb_sel = true;
  bench.h.apb_enable = false;
  bench.h.apb_write = true;
  bench.h.apb_addr = regs::kSwitchNumber;
  bench.h.apb_wdata = 0x5A5;
  bench.h.apb_strb = 0xF;
  bench.h.step();
  bench.h.apb_enable = true;
  for (int i = 0; i < 10; i++) {
    bench.h.step();
    if (bench.h.apb_done) fail("APB access completed while rst_ni was low");
  }
  fresh_model(bench, build);
  std::fill(bench.h.first_ready_cycle.begin(), bench.h.first_ready_cycle.end(), 0);
  bench.h.release_reset();
  uint64_t rise = bench.h.cycle;
  int waited = 0;
  do {
    bench.h.step();
    waited++;
  } while (!bench.h.apb_done && waited < 20);
  bench.h.apb_sel = false;
  bench.h.apb_enable = false;
  if (!bench.h.apb_done || bench.h.apb_error) fail("APB write across the reset release did not complete");
  bench.h.step();

  // a beat and responses ready in the first cycle after the release
  uint32_t offered = bench.h.first_cycle_tvalid;
  if (!offered) fail("no beat offered in the first cycle after reset");
  for (int i = 0; i < kMaxLinks; i++) {
    if (((offered >> i) & 1) && bench.h.first_ready_cycle[i] != rise + 3) {
      fail("link " + std::to_string(i) + " took its first beat after reset at cycle " +
           std::to_string(bench.h.first_ready_cycle[i]) + ", rst_ni rose at " + std::to_string(rise));
    }
  }
  if (!bench.h.first_cycle_responses_ready) fail("bready or rready low in the first cycle after reset");
  for (auto& link : bench.h.links) {
    link.stop();
    link.queue.clear();
  }

  // everything but the tables is back at its reset value
  auto& apb = bench.apb;
  expect_equal(apb.read(regs::kSwitchNumber), 0x5A5, "SWITCH_NUMBER written across the release");
  expect_equal(apb.read(regs::kStatus), 0, "STATUS after reset");
  expect_equal(apb.read(regs::kLinkEnable), 0, "LINK_ENABLE after reset");
  expect_equal(apb.read(regs::kRingWrite), 0, "RING_WRITE after reset");
  expect_equal(apb.read(regs::kIrqRaw), 0, "IRQ_RAW after reset");
  expect_equal(apb.read(regs::kActiveBank + regs::kBankControl), 0x300, "active CONTROL after reset");
  expect_equal(apb.read(regs::kShadowBank + regs::kBankHistPromptLo), 0, "shadow base after reset");
  apb.write(regs::kSnapshot, 1);
  for (unsigned i = 0; i < fc::kNumCounters; i++) {
    uint64_t expected = i == fc::kCntLinkDisabled ? bench.model->counters().global[i] : 0;
    expect_equal(apb.read(regs::kCount + 4 * i), expected, "COUNT[" + std::to_string(i) + "] after reset");
  }

  // a clean scan on the kept table; beats discarded after the release are already in the model
  bench.set_globals(128000, 64, 43);
  fc::Bank clean = hist_bank();
  clean.hist_prompt_base += 0x40000000;
  clean.hist_delayed_base += 0x40000000;
  bench.write_active_bank(clean);
  for (const auto& [crystal, entry] : bench.generator.table_for(both)) {
    bench.model->set_table(fc::kActive, crystal, entry);
  }
  bench.setup_ring(kRingBase + 0x100000, kRingSize);
  apb.write(regs::kIrqEnable, 0xFF);
  bench.set_link_enable(mask);
  shift_times(second, bench.scan_start());
  bench.queue(second);
  bench.drain();
  bench.check();
  char text[64];
  std::snprintf(text, sizeof text, " (status 0x%x, AXI %s at reset)", busy_status, axi_busy ? "busy" : "idle");
  return bench.summary + text;
}

// output stalled while one link backs up and another sends only heartbeats

std::string test_backpressure_stall(const TestArgs& args) {
  Bench bench(args.seed, 3);
  Build build = begin(bench);
  set_globals(bench, build, 128000);
  const int busy = 3, partner = 19, quiet = 11;
  const uint32_t mask = 1u << busy | 1u << partner | 1u << quiet;
  ScanConfig config = scan_config(20, 40, 1u << busy | 1u << partner);
  config.hot_link = busy;
  config.hot_rate_mcps = 60;
  auto singles = bench.generator.generate(config, 0);
  fc::Bank bank = hist_bank();
  bank.control = 0x300;
  bench.write_active_bank(bank);
  bench.load_table(singles);
  bench.setup_ring(kRingBase, kRingSize);
  bench.apb.write(regs::kIrqEnable, 0xFF);
  for (auto& link : bench.h.links) link.skew = 0;
  bench.h.links[partner].skew = 300 * kNs;
  bench.h.links[quiet].skew = 100 * kNs;

  // the model has no backlog, so it is given a skew bound no single can break, and the block
  // must then drop nothing as late either
  fc::Global global;
  global.num_links = build.links;
  global.hist_en = build.hist;
  global.delayed_en = build.delayed;
  global.skew = 40 * kUs;
  bench.model = std::make_unique<fc::Model>(global);
  bench.model->set_bank(fc::kActive, bank);
  for (const auto& [crystal, entry] : bench.generator.table_for(singles)) {
    bench.model->set_table(fc::kActive, crystal, entry);
  }

  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  run_until(bench, start + 8 * kUs);
  auto& memory = bench.h.memory;
  const double aw_rate = memory.aw_ready_rate, w_rate = memory.w_ready_rate;
  memory.aw_ready_rate = 0;
  memory.w_ready_rate = 0;
  uint64_t stalled_before = bench.h.stalled_beats;
  bench.h.watchdog_limit = 200000;
  run_until(bench, start + 28 * kUs);
  uint64_t busy_backlog = bench.h.links[busy].queue.size();
  memory.aw_ready_rate = aw_rate;
  memory.w_ready_rate = w_rate;
  if (bench.h.stalled_beats == stalled_before) fail("the stall never backed up a link");

  bench.drain();
  CheckOptions options;
  options.latency_target = false;
  bench.check(options);
  expect_equal(bench.last_global[fc::kCntLate], 0, "late singles after the stall");
  char text[96];
  std::snprintf(text, sizeof text, " stalled beats=%llu backlog=%llu",
                static_cast<unsigned long long>(bench.h.stalled_beats - stalled_before),
                static_cast<unsigned long long>(busy_backlog));
  return bench.summary + text;
}

// calibration table and ring registers read back

uint64_t table_value(uint32_t crystal, unsigned bank, unsigned salt) {
  uint64_t value = 0x9E3779B97F4A7C15ull * (crystal + 1) ^ (uint64_t{bank} << 40 | salt * 0x5851F42Dull);
  return value & ((uint64_t{1} << 58) - 1);
}

std::string test_table_readback(const TestArgs& args) {
  Bench bench(args.seed, 2);
  begin(bench);
  auto& apb = bench.apb;

  std::vector<std::string> findings;
  auto expect = [&findings](uint64_t got, uint64_t wanted, const std::string& what) {
    if (got != wanted) findings.push_back(what + " is " + hex(got) + ", expected " + hex(wanted));
  };

  // ring registers written with all ones and with a pattern
  struct RingCase {
    uint16_t addr;
    uint32_t mask;
    const char* name;
  };
  const RingCase ring_regs[] = {{regs::kRingBaseLo, 0xFFFFFFE0u, "RING_BASE_LO"},
                                {regs::kRingBaseHi, 0xFFu, "RING_BASE_HI"},
                                {regs::kRingSize, 0x7FFFFFE0u, "RING_SIZE"},
                                {regs::kRingRead, 0xFFFFFFF8u, "RING_READ"},
                                {regs::kRingLevel, 0x7FFFFFF8u, "RING_LEVEL"}};
  for (const RingCase& reg : ring_regs) {
    for (uint32_t pattern : {0xFFFFFFFFu, 0xA5A5A5A5u, 0x5A5A5A5Au, 0u}) {
      apb.write(reg.addr, pattern);
      expect(apb.read(reg.addr), pattern & reg.mask,
             std::string(reg.name) + " written with " + hex(pattern));
    }
  }
  apb.write_refused(regs::kRingWrite, 0xFFFFFFFFu);
  expect(apb.read(regs::kRingWrite), 0, "RING_WRITE after a refused write");

  // entries 600 to 607 in both banks, links disabled so the active bank is open
  const uint32_t first = 600;
  const uint32_t written = 8;
  const uint32_t read = 6;
  const uint32_t bank_bits[] = {0, 0x8000};
  std::map<std::pair<unsigned, uint32_t>, uint64_t> table;
  for (unsigned bank = 0; bank < 2; bank++) {
    apb.write(regs::kTableAddr, bank_bits[bank] | first);
    for (uint32_t crystal = first; crystal < first + written; crystal++) {
      uint64_t value = table_value(crystal, bank, 0);
      apb.write(regs::kTableDataLo, static_cast<uint32_t>(value));
      apb.write(regs::kTableDataHi, static_cast<uint32_t>(value >> 32));
      table[{bank, crystal}] = value;
    }
    expect(apb.read(regs::kTableAddr), bank_bits[bank] | (first + written), "TABLE_ADDR after the writes");
  }

  // two passes over the first six entries of each bank, with idle cycles between them
  auto read_entry = [&](unsigned bank, uint32_t crystal, const std::string& pass) {
    uint32_t low = apb.read(regs::kTableDataLo);
    expect(apb.read(regs::kTableAddr), bank_bits[bank] | crystal, "TABLE_ADDR after a low-word read");
    uint32_t high = apb.read(regs::kTableDataHi);
    expect(uint64_t{high} << 32 | low, table[{bank, crystal}],
           pass + " read of bank " + std::to_string(bank) + " entry " + std::to_string(crystal));
  };
  for (const char* pass : {"first", "second"}) {
    for (unsigned bank = 0; bank < 2; bank++) {
      apb.write(regs::kTableAddr, bank_bits[bank] | first);
      for (uint32_t crystal = first; crystal < first + read; crystal++) read_entry(bank, crystal, pass);
      expect(apb.read(regs::kTableAddr), bank_bits[bank] | (first + read), "TABLE_ADDR after the reads");
      bench.run(200);
    }
  }

  // entries never read, one of them next to the last read
  for (unsigned bank = 0; bank < 2; bank++) {
    apb.write(regs::kTableAddr, bank_bits[bank] | (first + read));
    for (uint32_t crystal = first + read; crystal < first + written; crystal++) {
      read_entry(bank, crystal, "only");
    }
  }

  // a low word held by a read must not reach the entry written next
  apb.write(regs::kTableAddr, first - 1);
  uint64_t below = table_value(first - 1, 0, 1);
  apb.write(regs::kTableDataLo, static_cast<uint32_t>(below));
  apb.write(regs::kTableDataHi, static_cast<uint32_t>(below >> 32));
  table[{0, first - 1}] = below;
  read_entry(0, first, "third");
  bench.run(200);
  apb.write(regs::kTableAddr, first - 1);
  for (uint32_t crystal = first - 1; crystal < first + written; crystal++) read_entry(0, crystal, "final");
  apb.write(regs::kTableAddr, 0x8000 | first);
  for (uint32_t crystal = first; crystal < first + written; crystal++) read_entry(1, crystal, "final");

  if (!findings.empty()) {
    std::string text = std::to_string(findings.size()) + " mismatches: " + findings[0];
    for (size_t i = 1; i < findings.size() && i < 6; i++) text += "; " + findings[i];
    fail(text);
  }
  return "ring registers and " + std::to_string(table.size()) + " table entries read back";
}

// active table bank written and read while every link runs at 340 Mcps

struct TimedAccess {
  ApbResult result;
  unsigned waited;
};

// one APB access, with the cycles its access phase held pready low
TimedAccess timed_transfer(Bench& bench, bool write, uint16_t addr, uint32_t data) {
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
    if (++waited > 64) fail("APB access to " + hex(addr) + " got no pready for 64 cycles");
  }
  h.apb_sel = false;
  h.apb_enable = false;
  bench.apb.transfers++;
  return {{h.apb_rdata, h.apb_error}, waited};
}

std::string test_table_active(const TestArgs& args) {
  Bench bench(args.seed, 32);
  bench.start();
  const uint32_t mask = 0xFFFFFFFFu;
  const double duration_us = 16;
  // the generator misses its nominal rate by a few percent either way, so scans are drawn until
  // one lands between 340 and 346 Mcps
  std::vector<ScanSingle> singles;
  for (double nominal = 336; singles.size() < 340 * duration_us || singles.size() > 346 * duration_us;
       nominal += 1) {
    if (nominal > 360) fail("no scan between 340 and 346 Mcps");
    singles = bench.generator.generate(scan_config(nominal, duration_us, mask), 0);
  }
  bench.set_globals(128000, 64, 43);
  bench.write_active_bank(list_bank());
  bench.load_table(singles);
  bench.setup_ring(kRingBase, kRingSize);
  bench.apb.write(regs::kIrqEnable, 0xFF);
  bench.set_skews(1900 * kNs);
  bench.set_link_enable(mask);
  const int64_t start = bench.scan_start();
  shift_times(singles, start);

  // crystals first seen 12 us into the scan get new entries, crystals seen early get their own
  // entry again, and crystals of no single get arbitrary words
  std::map<uint32_t, int64_t> first_seen;
  for (const auto& single : singles) first_seen.emplace(single.crystal(), single.raw_time);
  std::vector<uint32_t> late, busy, unused;
  auto& rng = bench.generator.rng();
  for (const auto& [crystal, time] : first_seen) {
    if (time >= start + 12 * kUs && late.size() < 60 && rng() % 4 == 0) late.push_back(crystal);
    if (time >= start + 1500 * kNs && time < start + 6 * kUs && busy.size() < 60 && rng() % 8 == 0) {
      busy.push_back(crystal);
    }
  }
  while (unused.size() < 60) {
    uint32_t crystal = static_cast<uint32_t>(rng() % (32 * 1024));
    if (!first_seen.count(crystal) && std::find(unused.begin(), unused.end(), crystal) == unused.end()) {
      unused.push_back(crystal);
    }
  }
  if (late.size() < 40 || busy.size() < 40) fail("scan too sparse for the chosen crystals");

  std::map<uint32_t, uint64_t> written;
  for (uint32_t crystal : late) {
    CalibrationEntry moved = bench.generator.calibration(crystal);
    moved.time_offset = std::clamp(moved.time_offset + 70, -256, 255);
    moved.energy_offset = std::clamp(moved.energy_offset - 24, -512, 511);
    moved.lower = 1650;
    written[crystal] = moved.encode();
  }
  for (uint32_t crystal : busy) written[crystal] = bench.generator.calibration(crystal).encode();
  for (uint32_t crystal : unused) written[crystal] = rng() & ((uint64_t{1} << 58) - 1);

  // the new entries must be in place before any single of their crystals arrives
  std::vector<uint32_t> order = busy;
  order.insert(order.end(), unused.begin(), unused.end());
  std::shuffle(order.begin(), order.end(), rng);
  order.insert(order.begin(), late.begin(), late.end());

  bench.queue(singles);
  run_until(bench, start + 1 * kUs);
  unsigned longest_write = 0, longest_read = 0;
  size_t reads = 0;
  auto expect_okay = [](const TimedAccess& access, const char* what, uint32_t crystal) {
    if (access.result.error) fail(std::string(what) + " of active entry " + std::to_string(crystal) + " refused");
  };
  auto read_back = [&](uint32_t crystal, const char* pass) {
    expect_okay(timed_transfer(bench, true, regs::kTableAddr, regs::kTableActiveBank | crystal), "TABLE_ADDR write", crystal);
    TimedAccess low = timed_transfer(bench, false, regs::kTableDataLo, 0);
    expect_okay(low, "TABLE_DATA_LO read", crystal);
    TimedAccess high = timed_transfer(bench, false, regs::kTableDataHi, 0);
    expect_okay(high, "TABLE_DATA_HI read", crystal);
    if (low.waited != 3 || high.waited != 0) {
      fail(std::string(pass) + " read of entry " + std::to_string(crystal) + " waited " +
           std::to_string(low.waited) + " and " + std::to_string(high.waited) +
           " cycles, expected 3 and 0");
    }
    longest_read = std::max(longest_read, low.waited);
    uint64_t entry = uint64_t{high.result.data} << 32 | low.result.data;
    if (entry != written[crystal]) {
      fail(std::string(pass) + " read of active entry " + std::to_string(crystal) + " is " + hex(entry) +
           ", expected " + hex(written[crystal]));
    }
    reads++;
  };
  for (size_t i = 0; i < order.size(); i++) {
    uint32_t crystal = order[i];
    uint64_t entry = written[crystal];
    TimedAccess accesses[] = {
        timed_transfer(bench, true, regs::kTableAddr, regs::kTableActiveBank | crystal),
        timed_transfer(bench, true, regs::kTableDataLo, static_cast<uint32_t>(entry)),
        timed_transfer(bench, true, regs::kTableDataHi, static_cast<uint32_t>(entry >> 32))};
    for (const TimedAccess& access : accesses) {
      expect_okay(access, "write", crystal);
      longest_write = std::max(longest_write, access.waited);
    }
    bench.model->set_table(fc::kActive, crystal, entry);
    if (i < late.size() && bench.h.now_time() > start + 11 * kUs) {
      fail("new entries written too late for the singles that need them");
    }

    // every third entry is read back at once, and the idle cycles keep the stolen calibration
    // cycles well inside the slack of the merge rate
    if (i % 3 == 2) read_back(crystal, "immediate");
    bench.run(6);
  }
  // runs of 32 neighbouring entries written back to back through the auto-increment, so that
  // each write arrives while the one before may still wait for a free table cycle
  for (int run = 0; run < 4; run++) {
    uint32_t first = static_cast<uint32_t>((3 + 8 * run) * 1024 + 16 * (10 + run));
    expect_okay(timed_transfer(bench, true, regs::kTableAddr, regs::kTableActiveBank | first),
                "TABLE_ADDR write", first);
    for (uint32_t crystal = first; crystal < first + 32; crystal++) {
      uint64_t entry = bench.generator.calibration(crystal).encode();
      TimedAccess accesses[] = {
          timed_transfer(bench, true, regs::kTableDataLo, static_cast<uint32_t>(entry)),
          timed_transfer(bench, true, regs::kTableDataHi, static_cast<uint32_t>(entry >> 32))};
      for (const TimedAccess& access : accesses) {
        expect_okay(access, "write", crystal);
        longest_write = std::max(longest_write, access.waited);
      }
      written[crystal] = entry;
      bench.model->set_table(fc::kActive, crystal, entry);
    }
    bench.run(40);
  }
  if (longest_write) fail("a table write waited " + std::to_string(longest_write) + " cycles");
  double busy_until_ns = static_cast<double>(bench.h.now_time() - start) / kNs;

  bench.drain();
  bench.check();
  for (const auto& [crystal, entry] : written) read_back(crystal, "final");
  uint64_t changed = 0;
  for (const fc::Single& single : bench.model->singles()) {
    changed += std::find(late.begin(), late.end(), single.crystal) != late.end();
  }
  if (!changed) fail("no single used a rewritten entry");
  char text[200];
  std::snprintf(text, sizeof text,
                " rate %.0f Mcps, entries written=%zu read=%zu during traffic to %.0f ns, singles on "
                "new entries=%llu, longest wait write %u read %u cycles, stalled cycles %llu",
                singles.size() / duration_us, written.size(), reads, busy_until_ns, static_cast<unsigned long long>(changed),
                longest_write, longest_read, static_cast<unsigned long long>(bench.h.stalled_cycles));
  return bench.summary + text;
}

// one crystal calibrated on every other cycle while its own active entry is rewritten 20 times

std::string test_table_hot_entry(const TestArgs& args) {
  Bench bench(args.seed, 1);
  Build build = begin(bench);
  set_globals(bench, build, 128000);
  const int hot = 5;
  const uint32_t local = local_index(20, 7);
  const uint32_t crystal = hot * 1024 + local;

  // singles 200 LSB apart: each prompt group holds two, and each delayed window one, with
  // 100 LSB or more between every window edge and a single, so offsets of up to 20 LSB never
  // change a group or a window
  fc::Bank bank = list_bank();
  bank.delay = 6500;
  for (auto& link : bench.h.links) link.skew = 0;
  const Plan timing = plan(bench);
  std::vector<Beat> beats;
  const int count = 6000;
  for (int i = 0; i < count; i++) {
    beats.push_back(beat_of(single_at(hot, local, timing.base + 1 * kUs + 200 * i)));
  }
  bench.write_active_bank(bank);
  Table table;
  table[crystal] = CalibrationEntry();
  load_table(bench, table);
  bench.setup_ring(kRingBase, kRingSize);
  probe_log().clear();
  rewind(bench, timing);
  bench.set_link_enable(1u << hot);
  send(bench, beats);
  run_until(bench, timing.base + 3 * kUs);

  // write j sets the time offset to j + 1, so the offset of every calibrated single names the
  // write it saw
  std::vector<uint64_t> completed;
  const int writes = 20;
  for (int j = 0; j < writes; j++) {
    CalibrationEntry entry;
    entry.time_offset = j + 1;
    uint64_t word = entry.encode();
    TimedAccess accesses[] = {
        timed_transfer(bench, true, regs::kTableAddr, regs::kTableActiveBank | crystal),
        timed_transfer(bench, true, regs::kTableDataLo, static_cast<uint32_t>(word)),
        timed_transfer(bench, true, regs::kTableDataHi, static_cast<uint32_t>(word >> 32))};
    for (const TimedAccess& access : accesses) {
      if (access.result.error || access.waited) fail("hot entry write refused or held");
    }
    completed.push_back(bench.h.cycle - 1);
    bench.model->set_table(fc::kActive, crystal, word);
    for (int i = 0; i < 25 + j % 7; i++) bench.h.step();
  }
  bench.drain();
  bench.check();

  // singles in beat order against the write each one used
  std::vector<uint64_t> accepted;
  for (const AcceptedBeat& beat : bench.h.beat_log) {
    if (beat.link == hot && !beat.heartbeat && ((beat.data >> 62) & 3) == 0) accepted.push_back(beat.cycle);
  }
  std::vector<uint64_t> raw, calibrated;
  for (const ProbeMerged& item : probe_log().merged) {
    if (item.crystal == crystal) raw.push_back(item.raw_time);
  }
  for (const ProbeCal& item : probe_log().cal) {
    if (!item.token && item.crystal == crystal) calibrated.push_back(item.cal_time);
  }
  if (raw.empty()) fail("probe log is empty, so fc_probe is not bound into fc_cdu");
  if (raw.size() != static_cast<size_t>(count) || calibrated.size() != raw.size() ||
      accepted.size() != raw.size()) {
    fail("hot singles: " + std::to_string(accepted.size()) + " accepted, " + std::to_string(raw.size()) +
         " merged, " + std::to_string(calibrated.size()) + " calibrated");
  }
  long last = -1;
  size_t either = 0;
  for (size_t k = 0; k < raw.size(); k++) {
    int64_t offset = static_cast<int64_t>((calibrated[k] - raw[k]) & kTimeMask);
    if (offset > writes) fail("single " + std::to_string(k) + " calibrated with offset " + std::to_string(offset));
    long used = static_cast<long>(offset) - 1;
    long settled = static_cast<long>(std::lower_bound(completed.begin(), completed.end(), accepted[k]) -
                                     completed.begin()) - 1;
    if (used < settled) {
      fail("single " + std::to_string(k) + " accepted at cycle " + std::to_string(accepted[k]) +
           " used write " + std::to_string(used) + ", write " + std::to_string(settled) +
           " completed before it");
    }
    if (used < last) {
      fail("single " + std::to_string(k) + " used write " + std::to_string(used) + " after a single that used write " +
           std::to_string(last));
    }
    either += used > settled;
    last = used;
  }
  if (last != writes - 1) fail("no single used the last write");
  return bench.summary + " hot singles=" + std::to_string(raw.size()) + " writes=" + std::to_string(writes) +
         " singles that saw a write completed after their beat=" + std::to_string(either);
}

// list-mode output held at AW and W, then at B

std::string test_list_stall(const TestArgs& args) {
  Bench bench(args.seed, 4);
  Build build = begin(bench);
  set_globals(bench, build, 128000);
  const uint32_t mask = 1u << 2 | 1u << 9 | 1u << 17 | 1u << 26;
  auto singles = bench.generator.generate(scan_config(60, 60, mask), 0);
  fc::Bank bank = list_bank();
  bench.write_active_bank(bank);
  bench.load_table(singles);
  bench.setup_ring(kRingBase, kRingSize);
  bench.apb.write(regs::kIrqEnable, 0xFF);
  bench.set_skews(200 * kNs);

  // stalled output backs the links up, so the model gets a skew bound no single can break
  fc::Global global;
  global.num_links = build.links;
  global.hist_en = build.hist;
  global.delayed_en = build.delayed;
  global.skew = 200 * kUs;
  bench.model = std::make_unique<fc::Model>(global);
  bench.model->set_bank(fc::kActive, bank);
  for (const auto& [crystal, entry] : bench.generator.table_for(singles)) {
    bench.model->set_table(fc::kActive, crystal, entry);
  }

  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);
  auto& memory = bench.h.memory;
  bench.h.watchdog_limit = 400000;
  run_until(bench, start + 5 * kUs);

  // address and data held back while responses flow
  const double aw_rate = memory.aw_ready_rate, w_rate = memory.w_ready_rate;
  const unsigned latency = memory.latency, jitter = memory.response_jitter;
  memory.aw_ready_rate = 0;
  memory.w_ready_rate = 0;
  uint64_t responses_before = memory.write_count;
  run_until(bench, start + 20 * kUs);
  uint64_t stall_responses = memory.write_count - responses_before;
  memory.aw_ready_rate = aw_rate;
  memory.w_ready_rate = w_rate;
  run_until(bench, start + 25 * kUs);

  // every write accepted at once, every response held for about 40 us
  memory.aw_ready_rate = 1.0;
  memory.w_ready_rate = 1.0;
  memory.latency = 17000;
  memory.response_jitter = 0;
  responses_before = memory.write_count;
  run_until(bench, start + 45 * kUs);
  uint64_t held_responses = memory.write_count - responses_before;
  memory.latency = latency;
  memory.response_jitter = jitter;
  memory.aw_ready_rate = aw_rate;
  memory.w_ready_rate = w_rate;

  bench.drain();
  CheckOptions options;
  options.latency_target = false;
  bench.check(options);
  expect_equal(bench.last_global[fc::kCntLate], 0, "late singles after the stalls");
  expect_equal(bench.last_global[fc::kCntRecordsDrop], 0, "records dropped after the stalls");
  if (bench.actual_records.size() < 100) fail("too few records to fill a queue");
  char text[96];
  std::snprintf(text, sizeof text, " responses during the W stall=%llu, during the B stall=%llu",
                static_cast<unsigned long long>(stall_responses),
                static_cast<unsigned long long>(held_responses));
  return bench.summary + text;
}

// list-mode beat packing by record count and by flush time

struct FlushPhase {
  std::vector<AxiMemory::ListWrite> writes;
  std::vector<uint64_t> records;
  std::vector<uint64_t> placed;
  std::string summary;
};

FlushPhase run_flush_phase(uint64_t seed, uint32_t flush, const std::vector<int64_t>& offsets) {
  Bench bench(seed, 32);
  Build build = begin(bench);
  set_globals(bench, build, 128000, flush);
  fc::Bank bank = list_bank();

  // one isolated prompt pair per offset, each on its own two links
  const Plan timing = plan(bench);
  std::vector<ScanSingle> singles;
  std::vector<uint32_t> closing;
  for (size_t k = 0; k < offsets.size(); k++) {
    const int64_t time = timing.base + 2 * kUs + offsets[k];
    const int link = static_cast<int>(2 * k) % build.links;
    singles.push_back(single_at(link, local_index(5 + 3 * static_cast<int>(k), 2), time));
    singles.push_back(single_at(link + 1, local_index(9 + 3 * static_cast<int>(k), 7), time + 40));
    closing.push_back(singles.back().crystal());
  }
  bench.write_active_bank(bank);
  Table table;
  add_entries(table, singles);
  load_table(bench, table);
  bench.setup_ring(kRingBase, kRingSize);
  rewind(bench, timing);
  bench.set_link_enable(0xFFFFFFFFu);
  std::vector<Beat> beats;
  for (const auto& single : singles) beats.push_back(beat_of(single));
  send(bench, beats);

  // cycle at which the closing single of each pair leaves calibration
  probe_log().clear();
  FlushPhase phase;
  phase.placed.assign(closing.size(), 0);
  size_t seen = 0;
  const int64_t end = timing.base + 2 * kUs + offsets.back() + 10 * kUs;
  while (bench.h.now_time() < end) {
    bench.run(1);
    const auto& cal = probe_log().cal;
    for (; seen < cal.size(); seen++) {
      if (cal[seen].token) continue;
      for (size_t k = 0; k < closing.size(); k++) {
        if (cal[seen].crystal == closing[k]) phase.placed[k] = bench.h.cycle;
      }
    }
  }
  bench.drain();
  bench.check();

  expect_equal(bench.model->events().size(), offsets.size(), "model events");
  for (size_t k = 0; k < closing.size(); k++) {
    if (phase.placed[k] == 0) fail("closing single of pair " + std::to_string(k) + " never calibrated");
  }
  phase.writes = bench.h.memory.list_writes;
  phase.records = bench.actual_records;
  phase.summary = bench.summary;
  return phase;
}

uint64_t record_word(const Line& data, int slot) {
  uint64_t word = 0;
  for (int i = 7; i >= 0; i--) word = word << 8 | data[8 * slot + i];
  return word;
}

std::string test_list_flush(const TestArgs& args) {
  char text[160];

  // four events within a long flush time fill exactly one beat
  constexpr uint32_t kLongFlush = 2000;
  const int64_t spacing = cycles_to_lsb(300);
  FlushPhase full = run_flush_phase(args.seed, kLongFlush, {0, spacing, 2 * spacing, 3 * spacing});
  expect_equal(full.records.size(), 4, "records with the long flush time");
  expect_equal(full.writes.size(), 1, "list-mode writes with the long flush time");
  const AxiMemory::ListWrite& beat = full.writes.front();
  if (beat.addr != kRingBase) fail("full beat written at " + hex(beat.addr));
  if (beat.strb != 0xFFFFFFFFu) fail("full beat written with strobes " + hex(beat.strb));
  for (int k = 0; k < 4; k++) {
    if (record_word(beat.data, k) != full.records[k]) fail("full beat record " + std::to_string(k));
  }
  if (full.placed.back() - full.placed.front() >= kLongFlush) fail("events spread beyond the flush time");
  if (beat.cycle < full.placed.back()) fail("full beat written before its last event");

  // one event alone goes out on the flush time as a partial beat
  constexpr uint32_t kShortFlush = 16;
  constexpr uint64_t kSlack = 200;
  FlushPhase partial = run_flush_phase(args.seed + 1, kShortFlush, {0, 3 * kUs});
  expect_equal(partial.records.size(), 2, "records with the short flush time");
  expect_equal(partial.writes.size(), 2, "list-mode writes with the short flush time");
  const AxiMemory::ListWrite& first = partial.writes[0];
  const AxiMemory::ListWrite& second = partial.writes[1];
  if (first.addr != kRingBase || second.addr != kRingBase) {
    fail("partial beats written at " + hex(first.addr) + " and " + hex(second.addr));
  }
  if (first.strb != 0xFFu) fail("first partial beat written with strobes " + hex(first.strb));
  if (second.strb != 0xFF00u) fail("second partial beat written with strobes " + hex(second.strb));
  if (record_word(first.data, 0) != partial.records[0]) fail("first partial beat record");
  if (record_word(second.data, 1) != partial.records[1]) fail("second partial beat record");

  // the calibration cycle of the closing single is the earliest the record can be placed
  for (size_t k = 0; k < 2; k++) {
    const uint64_t placed = partial.placed[k], written = partial.writes[k].cycle;
    if (written < placed + kShortFlush || written > placed + kShortFlush + kSlack) {
      fail("partial beat " + std::to_string(k) + " written " + std::to_string(written - placed) +
           " cycles after its closing single was calibrated");
    }
  }

  std::snprintf(text, sizeof text, " full beat %llu cycles after the last event, partial beats %llu and %llu cycles",
                static_cast<unsigned long long>(beat.cycle - full.placed.back()),
                static_cast<unsigned long long>(first.cycle - partial.placed[0]),
                static_cast<unsigned long long>(second.cycle - partial.placed[1]));
  return full.summary + text;
}

// a link disabled while its FIFO is held full by a stalled write channel

struct PortEvent {
  bool is_beat;
  uint64_t cycle;
  uint32_t tvalid;
  uint32_t tready;
  AcceptedBeat beat;
};

std::string test_link_flush(const TestArgs& args) {
  Bench bench(args.seed, 4);
  Build build = begin(bench);
  set_globals(bench, build, 128000);
  const int flushed = 8;
  const uint32_t mask = 1u << 0 | 1u << flushed | 1u << 16 | 1u << 24;
  auto singles = bench.generator.generate(scan_config(100, 30, mask), 0);
  fc::Bank bank = list_bank();
  bench.write_active_bank(bank);
  bench.load_table(singles);
  bench.setup_ring(kRingBase, kRingSize);
  bench.apb.write(regs::kIrqEnable, 0xFF);
  for (auto& link : bench.h.links) link.skew = 0;
  bench.h.links[16].skew = 200 * kNs;

  // the model has no backlog, so it gets a skew bound that no single can break
  fc::Global global;
  global.num_links = build.links;
  global.hist_en = build.hist;
  global.delayed_en = build.delayed;
  global.skew = 40 * kUs;
  bench.model = std::make_unique<fc::Model>(global);
  bench.model->set_bank(fc::kActive, bank);
  for (const auto& [crystal, entry] : bench.generator.table_for(singles)) {
    bench.model->set_table(fc::kActive, crystal, entry);
  }

  // port events are held back until the number of flushed singles is known
  std::vector<PortEvent> events;
  size_t disable_at = 0;
  auto feed_beat = bench.h.on_beat;
  auto feed_cycle = bench.h.on_cycle;
  bench.h.on_beat = [&events](const AcceptedBeat& beat) {
    events.push_back({true, beat.cycle, 0, 0, beat});
  };
  bench.h.on_cycle = [&events](uint64_t cycle, uint32_t tvalid, uint32_t tready) {
    events.push_back({false, cycle, tvalid, tready, AcceptedBeat{}});
  };

  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);
  run_until(bench, start + 6 * kUs);

  // stall the write channel until the links back up
  auto& memory = bench.h.memory;
  const double aw_rate = memory.aw_ready_rate, w_rate = memory.w_ready_rate;
  memory.aw_ready_rate = 0;
  memory.w_ready_rate = 0;
  uint64_t stalled_before = bench.h.stalled_beats;
  bench.h.watchdog_limit = 200000;
  run_until(bench, start + 18 * kUs);
  if (bench.h.stalled_beats == stalled_before) fail("the stall never backed up a link");

  const uint32_t kept_mask = mask & ~(1u << flushed);
  bench.apb.write(regs::kLinkEnable, kept_mask);
  disable_at = events.size();
  bench.link_mask = kept_mask;
  bench.h.links[flushed].queue.clear();

  run_until(bench, start + 21 * kUs);
  memory.aw_ready_rate = aw_rate;
  memory.w_ready_rate = w_rate;
  bench.drain();
  bench.snapshot_counters();
  const uint64_t flushed_count = bench.last_link_loss[flushed];
  if (!flushed_count) fail("the disabled link discarded no single");

  // replay into the model without the last singles accepted before the disable
  std::vector<bool> skip(events.size(), false);
  uint64_t left = flushed_count;
  for (size_t i = disable_at; i-- > 0 && left;) {
    if (events[i].is_beat && events[i].beat.link == flushed && !events[i].beat.heartbeat) {
      skip[i] = true;
      left--;
    }
  }
  if (left) fail("more singles discarded than the link accepted");
  bench.h.on_beat = feed_beat;
  bench.h.on_cycle = feed_cycle;
  for (size_t i = 0; i < events.size(); i++) {
    if (i == disable_at) bench.model->set_link_enable(kept_mask);
    if (skip[i]) continue;
    if (events[i].is_beat) {
      feed_beat(events[i].beat);
    } else {
      feed_cycle(events[i].cycle, events[i].tvalid, events[i].tready);
    }
  }

  bench.model->finish();
  const fc::Warnings& warnings = bench.model->warnings();
  if (warnings.epoch_ambiguous || warnings.reorder_overflow_possible ||
      warnings.reference_loss_ambiguous || warnings.unwritten_table_entries) {
    fail("link_flush stimulus outside what the model can predict");
  }
  CheckOptions options;
  options.require_clean_model = false;
  options.latency_target = false;
  options.counters = false;
  bench.check(options);

  // the discarded singles are accepted on the link and lost there, and nowhere else
  fc::Counters expected = bench.model->counters();
  expected.link_singles[flushed] += flushed_count;
  expected.link_loss[flushed] += flushed_count;
  bench.snapshot_counters();
  std::string report = fc::compare_counters(expected, bench.last_global, bench.last_link_singles,
                                            bench.last_link_loss);
  if (!report.empty()) {
    std::fprintf(stderr, "%s", report.c_str());
    fail("counters after the flush: " + report.substr(0, 200));
  }
  // dead, pile-up and energy-window singles passed the link and are counted as accepted
  size_t passed = 0;
  for (const auto& single : bench.model->singles()) {
    passed += single.link == flushed &&
              (single.fate == fc::Fate::kKept || single.fate == fc::Fate::kDead ||
               single.fate == fc::Fate::kPileup || single.fate == fc::Fate::kEnergyWindow);
  }
  expect_equal(bench.last_link_singles[flushed] - flushed_count, passed,
               "singles of the disabled link that passed to calibration");
  expect_equal(bench.last_global[fc::kCntLate], 0, "late singles after the stall");
  return bench.summary + " flushed=" + std::to_string(flushed_count);
}

}  // namespace

void add_status_tests(std::map<std::string, TestBody>& registry) {
  registry["errors_link"] = test_errors_link;
  registry["errors_link_jump"] = test_errors_link_jump;
  registry["errors_pipeline"] = test_errors_pipeline;
  registry["errors_axi"] = test_errors_axi;
  registry["counters_snapshot"] = test_counters_snapshot;
  registry["irq_regs"] = test_irq_regs;
  registry["csr_access"] = test_csr_access;
  registry["reset_mid_all"] = test_reset_mid_all;
  registry["backpressure_stall"] = test_backpressure_stall;
  registry["table_readback"] = test_table_readback;
  registry["list_stall"] = test_list_stall;
  registry["list_flush"] = test_list_flush;
  registry["link_flush"] = test_link_flush;
  registry["triples"] = test_triples;
  registry["table_active"] = test_table_active;
  registry["table_hot_entry"] = test_table_hot_entry;
}
