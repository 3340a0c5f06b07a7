#include "tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <random>
#include <set>
#include <sstream>

#include "bench.h"

namespace {

constexpr uint64_t kRingBase = 0x0010000000ull;
constexpr uint32_t kRingSize = 64 * 1024;
constexpr uint64_t kHistPromptBase = 0x0100000000ull;
constexpr uint64_t kHistDelayedBase = 0x0120000000ull;
constexpr int64_t kNs = kLsbPerNs;
constexpr int64_t kUs = 1000 * kNs;

// a spread close to the skew bound
constexpr int64_t kFullSkew = 1900 * kNs;

// links spread evenly round the ring, so that opposite modules see each other
uint32_t mask_of(int links) {
  uint32_t mask = 0;
  for (int i = 0; i < links; i++) mask |= 1u << (i * 32 / links);
  return mask;
}

uint32_t local_index(int ring, int offset) { return static_cast<uint32_t>(ring << 4 | offset); }

// full radial range, so that every pair of distinct transaxial crystals is kept
fc::Bank list_bank(unsigned policy = fc::kTakeAll) {
  fc::Bank bank;
  bank.control = 0x300 | policy;
  bank.radial = 256;
  return bank;
}

// histogram and both list-mode kinds, 16 TOF bins of 25 LSB
fc::Bank scan_bank(unsigned policy = fc::kTakeAll) {
  fc::Bank bank;
  bank.control = 0xF00 | policy;
  bank.tof_bins = 16;
  bank.tof_half = 200;
  bank.tof_recip = 65536 / 25;
  bank.hist_prompt_base = kHistPromptBase;
  bank.hist_delayed_base = kHistDelayedBase;
  bank.stride_radial = 16;
  bank.stride_view = 256 * 16;
  bank.stride_plane = 256 * 256 * 16;
  return bank;
}

std::vector<Source> phantom() {
  std::vector<Source> sources;
  Source point;
  point.x0 = 5;
  point.y0 = -3;
  point.z0 = 1;
  point.weight = 2;
  sources.push_back(point);
  Source offset_point;
  offset_point.x0 = -12;
  offset_point.y0 = 8;
  offset_point.z0 = -2;
  sources.push_back(offset_point);
  Source line;
  line.line = true;
  line.x0 = -10;
  line.y0 = -10;
  line.z0 = -4;
  line.x1 = 15;
  line.y1 = 12;
  line.z1 = 4;
  sources.push_back(line);
  return sources;
}

// modules send in raw-time order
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

// common configuration after reset, with the table loaded for the given singles
void configure(Bench& bench, const fc::Bank& bank, const std::vector<ScanSingle>& singles,
               uint32_t ring_size = kRingSize, uint32_t skew = 128000) {
  bench.set_globals(skew, 64, 43);
  bench.write_active_bank(bank);
  bench.load_table(singles);
  bench.setup_ring(kRingBase, ring_size);
  bench.apb.write(regs::kIrqEnable, 0xFF);
}

// points every link's module clock so that the current cycle shows the given time
void set_time(Bench& bench, int64_t module_time) {
  bench.h.time_base = module_time - cycles_to_lsb(static_cast<int64_t>(bench.h.cycle));
}

std::string finish(Bench& bench, const CheckOptions& options = CheckOptions()) {
  bench.drain();
  bench.check(options);
  return bench.summary;
}

void check_irq(Bench& bench, unsigned bit, bool expected, const char* what) {
  uint32_t raw = bench.apb.read(regs::kIrqRaw);
  if (((raw >> bit) & 1) != (expected ? 1u : 0u)) {
    fail(std::string(what) + (expected ? " interrupt not raised" : " interrupt raised"));
  }
  uint32_t status = bench.apb.read(regs::kIrqStatus);
  uint32_t enable = bench.apb.read(regs::kIrqEnable);
  if (status != (raw & enable)) fail("IRQ_STATUS is not IRQ_RAW & IRQ_ENABLE");
  if (bench.h.irq != (status != 0)) fail("irq_o does not match IRQ_STATUS");
}

// scans are generated from time zero and shifted once the links have started
std::vector<ScanSingle> scan(Bench& bench, const ScanConfig& config) {
  return bench.generator.generate(config, 0);
}

void start_scan(Bench& bench, std::vector<ScanSingle>& singles, uint32_t mask) {
  bench.set_link_enable(mask);
  shift_times(singles, bench.scan_start());
  bench.queue(singles);
}

// smoke

std::string test_smoke(const TestArgs& args) {
  Bench bench(args.seed, args.links ? args.links : 4);
  bench.start();

  std::vector<ScanSingle> singles;
  auto& generator = bench.generator;
  int64_t t = 0;
  for (int i = 0; i < 6; i++) {
    singles.push_back(generator.make_single(0, local_index(10 + i, i), t, 511));
    singles.push_back(generator.make_single(2, local_index(12 + i, 15 - i), t + 40 + 7 * i, 505));
    t += 300 * kNs;
  }
  singles.push_back(generator.make_single(1, local_index(3, 3), t, 511));
  singles.push_back(generator.make_single(3, local_index(30, 8), t + 5, 480));
  t += 400 * kNs;
  singles.push_back(generator.make_single(1, local_index(40, 1), t, 511));
  sort_by_raw(singles);

  configure(bench, list_bank(), singles);

  // strobes, refused accesses and the ring level
  auto& apb = bench.apb;
  apb.write(regs::kFlush, 0x1234);
  if (apb.transfer(true, regs::kFlush, 0xABCD, 0x2).error) fail("strobed FLUSH write refused");
  if (apb.read(regs::kFlush) != 0xAB34) fail("FLUSH write did not honour pstrb");
  apb.write(regs::kFlush, 64);
  if (!apb.transfer(false, 0x0400, 0).error) fail("unmapped read not refused");
  apb.write_refused(regs::kId, 0);
  apb.write(regs::kRingLevel, 8);

  bench.set_skews(200 * kNs);
  start_scan(bench, singles, 0xF);
  std::string summary = finish(bench);
  if (bench.actual_records.size() != 7) fail("smoke expects 7 prompt records");
  check_irq(bench, regs::kIrqRingFull, false, "ring full");
  check_irq(bench, regs::kIrqRingLevel, true, "ring level");
  return summary;
}

// window edge

std::string test_window_edge(const TestArgs& args) {
  Bench bench(args.seed, 4);
  bench.start();
  auto& generator = bench.generator;

  fc::Bank bank = list_bank();
  bank.window = 256;
  std::vector<ScanSingle> singles;
  int64_t t = 0;
  const int64_t steps[] = {256, 255, 256, 255, 0, 1, 257};
  for (int64_t step : steps) {
    singles.push_back(generator.make_single(0, local_index(20, 4), t, 511));
    singles.push_back(generator.make_single(2, local_index(22, 9), t + step, 511));
    t += 2 * kUs;
  }
  sort_by_raw(singles);

  configure(bench, bank, singles);
  bench.set_skews(300 * kNs);
  start_scan(bench, singles, 0xF);
  std::string summary = finish(bench);

  // pairs at W give nothing, pairs inside give one prompt each
  int prompts = 0;
  for (const auto& record : bench.model->records()) prompts += record.kind == fc::kRecPrompt;
  if (prompts != 4) fail("model does not give the window-edge outcome the test was built for");
  return summary;
}

// multiples

void add_group(ScanGenerator& generator, std::vector<ScanSingle>& out, int64_t t0, int count,
               int64_t spacing, int first_link, const std::vector<double>& energies) {
  for (int i = 0; i < count; i++) {
    int link = (first_link + 5 * i) % 32;
    double energy = energies[i % energies.size()];
    out.push_back(generator.make_single(link, local_index((7 * i + 3) % 64, (3 * i) % 16),
                                        t0 + i * spacing, energy));
  }
}

std::string test_multiples(const TestArgs& args) {
  std::string summary;
  const unsigned policies[] = {fc::kTakeAll, fc::kKillAll, fc::kHighestEnergy};
  for (unsigned policy : policies) {
    Bench bench(args.seed + policy, 32);
    bench.generator.realistic_calibration = false;
    bench.start();
    auto& generator = bench.generator;
    fc::Bank bank = list_bank(policy);
    const int64_t delay = bank.delay;

    std::vector<ScanSingle> singles;
    int64_t t = 0;
    const std::vector<double> rising = {450, 470, 490, 510, 530, 550, 570, 590, 610};
    const std::vector<double> equal = {520, 520, 500};
    const std::vector<double> mixed = {480, 600, 520, 600, 450, 630, 510};

    // prompt groups of 3, 9 and 17 with a few delayed partners each
    struct Case {
      int prompts;
      int delayed;
      const std::vector<double>* energies;
    };
    const Case cases[] = {{3, 1, &rising}, {3, 2, &equal},  {9, 3, &mixed},  {17, 1, &rising},
                          {2, 9, &mixed},  {1, 3, &rising}, {2, 17, &equal}, {3, 0, &mixed}};
    int first_link = 0;
    for (const Case& c : cases) {
      t += 3 * kUs;
      add_group(generator, singles, t - delay + 20, c.delayed, 13, first_link + 2, *c.energies);
      add_group(generator, singles, t, c.prompts, 15, first_link, *c.energies);
      first_link = (first_link + 3) % 32;
    }
    sort_by_raw(singles);

    configure(bench, bank, singles);
    bench.set_skews(500 * kNs);
    start_scan(bench, singles, 0xFFFFFFFFu);

    // 17 singles inside one window always sit within 8 ns, but they arrive in calibrated order
    // here, so the reorder buffer cannot drop one
    CheckOptions options;
    options.require_clean_model = false;
    options.extra_counters.push_back({fc::kCntReorderDrop, 0});
    bench.drain();
    const fc::Warnings& warnings = bench.model->warnings();
    bench.model->finish();
    if (warnings.late_ambiguous || warnings.epoch_ambiguous || warnings.history_near_limit ||
        warnings.unwritten_table_entries) {
      fail("multiples stimulus outside what the model can predict");
    }
    bench.check(options);
    summary += "policy " + std::to_string(policy) + ": " + bench.summary + "; ";
  }
  return summary;
}

// random scans

ScanConfig scan_config(double rate, double duration_us, uint32_t mask) {
  ScanConfig config;
  config.rate_mcps = rate;
  config.duration_us = duration_us;
  config.sources = phantom();
  config.link_mask = mask;
  return config;
}

// a trial model run on the singles in plain time order finds the busiest histogram counters,
// which are then preset close to saturation. The checked values still come from the model that
// sees the beats in the order the block took them.
size_t preset_saturation(Bench& bench, const std::vector<ScanSingle>& singles, const fc::Bank& bank,
                         uint32_t mask, size_t count) {
  fc::Global global;
  global.link_enable = mask;
  fc::Model trial(global);
  trial.set_bank(fc::kActive, bank);
  for (const auto& [crystal, entry] : bench.generator.table_for(singles)) {
    trial.set_table(fc::kActive, crystal, entry);
  }
  TrialHeartbeats heartbeats(trial);
  for (int link = 0; link < kMaxLinks; link++) {
    if ((mask >> link) & 1) heartbeats.send(link, singles.front().raw_time - kUs);
  }
  for (const auto& single : singles) {
    heartbeats.send(single.link, single.raw_time);
    trial.beat(single.link, encode_single(single));
  }
  trial.finish();

  std::vector<std::pair<uint16_t, uint64_t>> busiest;
  for (const auto& [addr, value] : trial.hist()) busiest.push_back({value, addr});
  std::sort(busiest.rbegin(), busiest.rend());
  size_t preset = 0;
  for (const auto& [value, addr] : busiest) {
    if (preset == count) break;
    bench.preset_hist(addr, static_cast<uint16_t>(value >= 2 ? 0xFFFE : 0xFFFF));
    preset++;
  }
  return preset;
}

std::string run_scan(const TestArgs& args, double rate, double duration_us, int64_t skew,
                     int64_t start_time, unsigned policy = fc::kTakeAll, bool saturate = false) {
  int links = args.links ? args.links : 32;
  uint32_t mask = mask_of(links);
  Bench bench(args.seed, links);
  bench.start();
  // without the histogrammer there is nothing to saturate
  saturate = saturate && ((bench.build_register >> 8) & 1);
  auto singles = scan(bench, scan_config(rate, duration_us, mask));
  fc::Bank bank = scan_bank(policy);
  if (saturate) bank.control |= regs::kControlPileupReject;
  configure(bench, bank, singles);
  bench.set_skews(skew);
  set_time(bench, start_time);
  bench.set_link_enable(mask);
  shift_times(singles, bench.scan_start());
  size_t preset = saturate ? preset_saturation(bench, singles, bank, mask, 6) : 0;
  bench.queue(singles);
  std::string summary = finish(bench);
  if (saturate && (!preset || bench.last_global[regs::kCntHistSaturations] == 0)) {
    fail("no histogram counter saturated (" + std::to_string(preset) + " preset)");
  }
  char text[96];
  std::snprintf(text, sizeof text, " histogram %.1f M increments/s, %u saturated",
                bench.model->counters().global[fc::kCntHistIncr] / duration_us,
                bench.last_global[regs::kCntHistSaturations]);
  return summary + text;
}

std::string test_scan_random(const TestArgs& args) {
  return run_scan(args, 150, 40, 1000 * kNs, 0x0000123456789ALL, fc::kTakeAll, true);
}

std::string test_time_high(const TestArgs& args) {
  // starts above 2^47 and crosses the 2^48 wrap halfway through the scan
  int64_t start = (int64_t{1} << 48) - 6 * kUs;
  return run_scan(args, 100, 20, kFullSkew, start);
}

std::string test_rate_340(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = mask_of(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = scan(bench, scan_config(340, 30, mask));
  fc::Bank bank = scan_bank();
  bank.control = 0x300;
  configure(bench, bank, singles);
  bench.set_skews(kSkewBound);
  set_time(bench, 0x00007A5A5A5A0000LL);
  start_scan(bench, singles, mask);
  CheckOptions options;
  options.full_skew = true;
  std::string summary = finish(bench, options);

  // no loss anywhere in the block
  for (const fc::Single& single : bench.model->singles()) {
    if (single.fate == fc::Fate::kLate || single.fate == fc::Fate::kNoReference) {
      fail("rate_340 stimulus has a late or unreferenced single");
    }
  }
  const auto& counters = bench.last_global;
  for (unsigned index : {regs::kCntLate, regs::kCntReorderDrop, regs::kCntHistoryLost,
                         regs::kCntRecordsDropped, regs::kCntRecordsLost}) {
    if (counters[index]) fail("loss counter " + std::to_string(index) + " is not zero");
  }
  char text[64];
  std::snprintf(text, sizeof text, " rate %.0f Mcps", singles.size() / 30.0);
  return summary + text;
}

// uncorrelated singles only, where delayed and prompt totals must agree within statistics

std::string test_randoms_only(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = mask_of(links);
  Bench bench(args.seed, links);
  bench.start();
  ScanConfig config = scan_config(250, 20, mask);
  config.sources.clear();
  auto singles = scan(bench, config);
  fc::Bank bank = scan_bank();
  bank.control = 0x300;
  configure(bench, bank, singles);
  bench.set_skews(kFullSkew);
  start_scan(bench, singles, mask);
  std::string summary = finish(bench);

  double prompts = bench.last_global[fc::kCntPrompts];
  double delayeds = bench.last_global[fc::kCntDelayeds];
  if (prompts < 100 || std::fabs(prompts - delayeds) > 4 * std::sqrt(prompts + delayeds)) {
    fail("prompt and delayed totals " + std::to_string(static_cast<int>(prompts)) + " and " +
         std::to_string(static_cast<int>(delayeds)) + " differ beyond statistics");
  }
  return summary + " prompts=" + std::to_string(static_cast<int>(prompts)) +
         " delayeds=" + std::to_string(static_cast<int>(delayeds));
}

// far beyond the sorter and histogram capacity, so the block must back-pressure its links
// and still lose nothing inside

std::string test_overload(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = mask_of(links);
  Bench bench(args.seed, links);
  bench.start();
  ScanConfig config = scan_config(380, 30, mask);
  config.scatter_fraction = 0.1;
  config.background_photopeak = 0.9;
  auto singles = scan(bench, config);
  fc::Bank bank = scan_bank();
  bank.window = 512;
  configure(bench, bank, singles);
  bench.set_skews(1000 * kNs);
  start_scan(bench, singles, mask);
  bench.drain();
  if (bench.h.stalled_cycles == 0) fail("the block never back-pressured its links");

  // a backlogged link never uses M - S, so none of its singles can be late
  bench.model->finish();
  size_t late = 0;
  for (const auto& single : bench.model->singles()) late += single.fate == fc::Fate::kLate;
  if (late) {
    fail("the model counts " + std::to_string(late) +
         " singles of back-pressured links as late, which a backlogged link never is");
  }
  CheckOptions options;
  options.latency_target = false;
  bench.check(options);
  std::string summary = bench.summary;
  return summary + " stalled cycles=" + std::to_string(bench.h.stalled_cycles);
}

// one link silent for 5 us, then sending its backlog

std::string test_silent_link(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = mask_of(links);
  const int silent = links >= 32 ? 5 : 32 / links;
  Bench bench(args.seed, links);
  bench.start();
  auto singles = scan(bench, scan_config(300.0 * links / 32, 14, mask));
  fc::Bank bank = scan_bank();
  bank.control = 0x300;
  configure(bench, bank, singles);
  bench.set_skews(kFullSkew);
  set_time(bench, 0x0000300000000000LL);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);

  // the backlog arrives when the link resumes, one beat a cycle while M keeps rising
  LinkDriver& link = bench.h.links[silent];
  link.silent_from = start + 3 * kUs - link.skew;
  link.silent_until = link.silent_from + 5 * kUs;
  bench.queue(singles);
  std::string summary = finish(bench);
  size_t late = 0, kept = 0;
  for (const auto& single : bench.model->singles()) {
    if (single.link != silent) continue;
    late += single.fate == fc::Fate::kLate;
    kept += single.fate == fc::Fate::kKept &&
            single.raw_time >= static_cast<uint64_t>(link.silent_from);
  }
  if (!late || bench.last_global[regs::kCntLate] == 0) fail("silent link produced no late singles");
  if (!kept) fail("silent link kept none of its singles after the silence");
  check_irq(bench, regs::kIrqLinkError, true, "link error");
  return summary + " late=" + std::to_string(late);
}

// one hot link across a 37-bit wrap of the module time

std::string test_hot_link_wrap(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = mask_of(links);
  Bench bench(args.seed, links);
  bench.start();
  ScanConfig config = scan_config(60, 10, mask);
  config.hot_link = 7 % links;
  config.hot_rate_mcps = 80;
  auto singles = scan(bench, config);
  configure(bench, scan_bank(), singles);
  bench.set_skews(kFullSkew);
  int64_t wrap = int64_t{5} << 37;
  set_time(bench, wrap - 4 * kUs);
  start_scan(bench, singles, mask);
  if (!(singles.front().raw_time < wrap && singles.back().raw_time > wrap)) {
    fail("scan does not cross the 37-bit wrap");
  }
  return finish(bench);
}

// one faulty single on a link, plus the other bad beats the drivers can make

std::string test_out_of_order(const TestArgs& args) {
  int links = args.links ? args.links : 8;
  uint32_t mask = mask_of(links);
  const int faulty_link = 32 / links;
  Bench bench(args.seed, links);
  bench.start();
  auto singles = scan(bench, scan_config(10.0 * links, 10, mask));
  fc::Bank bank = scan_bank();
  bank.control = 0x300;
  configure(bench, bank, singles);
  bench.set_skews(600 * kNs);
  start_scan(bench, singles, mask);

  // the faulty single follows the 40th single of its link and is 80 ns older
  LinkDriver& link = bench.h.links[faulty_link];
  if (link.queue.size() < 60) fail("faulty link has too few singles for the test");
  auto insert_after = [&link](size_t position, uint64_t data) {
    LinkBeat beat = link.queue[position];
    beat.kind = BeatKind::kRaw;
    beat.data = data;
    beat.source = -1;
    link.queue.insert(link.queue.begin() + static_cast<long>(position) + 1, beat);
  };
  ScanSingle faulty;
  faulty.link = faulty_link;
  faulty.local = local_index(33, 5);
  faulty.energy = 1900;
  faulty.raw_time = link.queue[40].time - 80 * kNs;
  insert_after(40, encode_single(faulty));

  // a reserved kind and a bad crystal index on the same link
  insert_after(20, (uint64_t{2} << 62) | 0x123456789ull);
  ScanSingle bad_crystal;
  bad_crystal.link = faulty_link;
  bad_crystal.local = 0x400 | local_index(2, 2);
  bad_crystal.energy = 2000;
  bad_crystal.raw_time = link.queue[50].time;
  insert_after(50, encode_single(bad_crystal));

  std::string summary = finish(bench);
  const auto& counters = bench.last_global;
  if (counters[regs::kCntOutOfOrder] != 1) fail("out-of-order count is not one");
  if (counters[regs::kCntFormat] != 1) fail("format error count is not one");
  if (counters[regs::kCntBadCrystal] != 1) fail("bad crystal count is not one");
  if (bench.last_link_loss[faulty_link] != 3) fail("faulty link loss count is not three");
  size_t kept = 0;
  for (const auto& single : bench.model->singles()) {
    kept += single.fate != fc::Fate::kOutOfOrder && single.fate != fc::Fate::kBadCrystal &&
            single.fate != fc::Fate::kLate && single.fate != fc::Fate::kNoReference &&
            single.fate != fc::Fate::kDisabled;
  }
  if (kept != singles.size()) fail("a good single was lost at its link around the faulty one");
  check_irq(bench, regs::kIrqLinkError, true, "link error");
  return summary;
}

// reset in mid-traffic, then a beat and an APB access at once, then a clean scan

std::string test_reset_mid(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = mask_of(links);
  Bench bench(args.seed, links);
  bench.start();
  auto first = scan(bench, scan_config(150, 12, mask));
  auto second = scan(bench, scan_config(100, 8, mask));
  std::vector<ScanSingle> both = first;
  both.insert(both.end(), second.begin(), second.end());
  configure(bench, scan_bank(), both);
  bench.set_skews(1000 * kNs);
  start_scan(bench, first, mask);
  bench.run(lsb_to_cycles(6 * kUs));
  bool axi_busy = !bench.h.memory.idle();

  // reset with beats still offered on every link
  bench.h.rst_n = false;
  bench.h.cycles_since_release = 0;
  bench.h.memory.clear();
  bench.h.apb_sel = false;
  bench.h.apb_enable = false;
  bench.reader.size = 0;
  bench.reader.records.clear();
  bench.h.steps(12);
  bench.new_model();
  std::fill(bench.h.first_ready_cycle.begin(), bench.h.first_ready_cycle.end(), 0);

  // rst_ni rises and an APB read starts in the same cycle. The synchronizer releases the
  // internal reset at the second edge, so registered outputs rise at the third.
  bench.h.release_reset();
  uint64_t rise = bench.h.cycle;
  ApbResult id = bench.apb.transfer(false, regs::kId, 0);
  if (id.error || id.data != regs::kIdValue) fail("APB read across the reset release");
  // checked last, so that the rest of the test still runs
  bool responses_ready = bench.h.first_cycle_responses_ready;
  uint32_t offered = bench.h.first_cycle_tvalid;
  if (!offered) fail("no beat offered in the first cycle after reset");
  for (int i = 0; i < kMaxLinks; i++) {
    if (((offered >> i) & 1) && bench.h.first_ready_cycle[i] != rise + 3) {
      fail("link " + std::to_string(i) + " took its first beat after reset at cycle " +
           std::to_string(bench.h.first_ready_cycle[i]) + ", rst_ni rose at " +
           std::to_string(rise));
    }
  }
  for (auto& link : bench.h.links) {
    link.stop();
    link.queue.clear();
  }

  // a write in the cycle after, then the clean scan on the retained table
  ApbResult write = bench.apb.transfer(true, regs::kFlush, 64);
  if (write.error) fail("APB write right after reset");
  if (bench.apb.read(regs::kLinkEnable) != 0) fail("links enabled after reset");
  if (bench.apb.read(regs::kRingWrite) != 0) fail("ring pointer kept across reset");
  bench.set_globals(128000, 64, 43);
  fc::Bank clean_bank = scan_bank();
  clean_bank.hist_prompt_base = kHistPromptBase + 0x40000000;
  clean_bank.hist_delayed_base = kHistDelayedBase + 0x40000000;
  bench.write_active_bank(clean_bank);
  for (const auto& [crystal, entry] : bench.generator.table_for(both)) {
    bench.model->set_table(fc::kActive, crystal, entry);
  }
  bench.setup_ring(kRingBase + 0x100000, kRingSize);
  bench.apb.write(regs::kIrqEnable, 0xFF);
  start_scan(bench, second, mask);
  std::string summary = finish(bench);
  if (!responses_ready) fail("bready or rready low in the first cycle after reset");
  return summary + (axi_busy ? " (AXI busy at reset)" : " (AXI idle at reset)");
}

// read pointer held until after a frame switch

std::string test_ring_full(const TestArgs& args) {
  int links = args.links ? args.links : 16;
  uint32_t mask = mask_of(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = scan(bench, scan_config(120, 12, mask));
  fc::Bank bank = list_bank();
  bank.control = 0x100;
  configure(bench, bank, singles, 512);
  bench.write_shadow_bank(bank);
  bench.set_skews(800 * kNs);
  bench.reader.hold = true;
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.arm_switch(static_cast<uint64_t>(start + 6 * kUs) & kTimeMask, regs::kArmNewFrame, 17);
  bench.queue(singles);

  bench.run_until_sent();
  bench.run(lsb_to_cycles(bench.max_skew() + 3 * kUs));
  bench.reader.poll();
  size_t held = bench.reader.records.size();
  if (held != 64) fail("ring holds " + std::to_string(held) + " records, not 64, while full");
  if (!(bench.apb.read(regs::kStatus) & regs::kStatusBusy)) {
    fail("switch done while its marker waits for ring space");
  }
  bench.reader.hold = false;
  bench.drain();

  CheckOptions options;
  options.records = false;
  options.latency_target = false;
  options.skip_counters = {fc::kCntRecords};
  options.extra_counters.clear();
  bench.check(options);

  // what was written is the expected stream with events left out, and every marker is there
  const auto& expected = bench.model->records();
  const auto& actual = bench.actual_records;
  constexpr uint64_t kLap = uint64_t{1} << 61;
  size_t position = 0, dropped = 0, markers = 0;
  for (const auto& record : expected) {
    if (position < actual.size() && (actual[position] & ~kLap) == record.word) {
      position++;
      markers += record.kind >= fc::kRecFrame;
    } else if (record.kind >= fc::kRecFrame) {
      fail("marker missing or out of place in the ring");
    } else {
      dropped++;
    }
  }
  if (position != actual.size()) fail("ring holds a record that is not in the expected stream");
  if (markers != 1) fail("frame marker missing");
  if (!dropped) fail("no event was dropped at a full ring");
  const auto& counters = bench.last_global;
  if (counters[regs::kCntRecordsDropped] != dropped) {
    fail("dropped count " + std::to_string(counters[regs::kCntRecordsDropped]) + ", expected " +
         std::to_string(dropped));
  }
  if (counters[regs::kCntRecords] != actual.size()) fail("records-written count");
  check_irq(bench, regs::kIrqRingFull, true, "ring full");
  if (bench.apb.read(regs::kStatus) & regs::kStatusBusy) fail("switch never completed");
  return bench.summary + " dropped=" + std::to_string(dropped);
}

// error responses on list-mode writes

std::string test_axi_errors(const TestArgs& args) {
  int links = args.links ? args.links : 16;
  uint32_t mask = mask_of(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = scan(bench, scan_config(120, 14, mask));
  fc::Bank bank = list_bank();
  bank.control = 0x100;
  const uint32_t ring_size = 4096;
  bench.h.memory.error_ranges.push_back({kRingBase + 0x100, kRingBase + 0x120, 2, true, false});
  bench.h.memory.error_ranges.push_back({kRingBase + 0x400, kRingBase + 0x440, 3, true, false});
  configure(bench, bank, singles, ring_size);
  bench.write_shadow_bank(bank);
  bench.set_skews(800 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.arm_switch(static_cast<uint64_t>(start + 7 * kUs) & kTimeMask, regs::kArmGate, 5);
  bench.queue(singles);
  bench.drain();

  CheckOptions options;
  options.records = false;
  options.extra_counters = {{fc::kCntRecordsDrop, 0}, {fc::kCntHistLost, 0}};
  bench.check(options);

  // each published slot holds the expected record unless its write failed
  const auto& expected = bench.model->records();
  const auto& records = bench.reader.records;
  if (records.size() != expected.size()) {
    fail("published " + std::to_string(records.size()) + " records, expected " +
         std::to_string(expected.size()));
  }
  constexpr uint64_t kLap = uint64_t{1} << 61;
  size_t lost_events = 0;
  bool lost_marker = false;
  for (size_t i = 0; i < records.size(); i++) {
    if (records[i].write_error) {
      if (expected[i].kind >= fc::kRecFrame)
        lost_marker = true;
      else
        lost_events++;
      continue;
    }
    if ((records[i].data & ~kLap) != expected[i].word) {
      fail("record " + std::to_string(i) + " is " + fc::record_string(records[i].data) +
           ", expected " + fc::record_string(expected[i].word));
    }
  }
  if (!lost_events) fail("no record fell on an error address");
  const auto& counters = bench.last_global;
  if (counters[regs::kCntRecordsLost] != lost_events) {
    fail("lost count " + std::to_string(counters[regs::kCntRecordsLost]) + ", expected " +
         std::to_string(lost_events));
  }
  if (counters[regs::kCntAxiErrors] != bench.h.memory.error_responses) fail("AXI error count");
  uint64_t error_addr = bench.apb.read(regs::kErrorAddrLo) |
                        (static_cast<uint64_t>(bench.apb.read(regs::kErrorAddrHi) & 0xFF) << 32);
  uint32_t info = bench.apb.read(regs::kErrorInfo);
  if (error_addr != bench.h.memory.last_error_addr) fail("ERROR_ADDR is not the last error");
  if ((info & 0x3F) != 0x20 || ((info >> 8) & 3) != bench.h.memory.last_error_resp ||
      ((info >> 12) & 1)) {
    fail("ERROR_INFO is not the last error");
  }
  check_irq(bench, regs::kIrqAxiError, true, "AXI error");
  check_irq(bench, regs::kIrqMarkerLost, lost_marker, "marker lost");
  return bench.summary + " lost=" + std::to_string(lost_events);
}

// a link enabled mid-scan that lags the others by 1.9 us

std::string test_link_enable(const TestArgs& args) {
  const int late_link = 2;
  uint32_t first_mask = mask_of(8);
  uint32_t full_mask = first_mask | 1u << late_link;
  Bench bench(args.seed, 9);
  bench.start();
  auto singles = scan(bench, scan_config(60, 12, full_mask));
  configure(bench, scan_bank(), singles);
  bench.set_skews(0);
  for (int i = 0; i < 32; i++) bench.h.links[i].skew = (i * 6) * kNs;
  bench.h.links[late_link].skew = 1900 * kNs;
  bench.set_link_enable(first_mask);
  int64_t start = bench.scan_start(200);
  shift_times(singles, start);
  std::vector<ScanSingle> early, late_singles;
  for (const auto& single : singles)
    (single.link == late_link ? late_singles : early).push_back(single);
  bench.queue(early);

  // enable the lagging link 4 us into the scan, whose module starts once the link runs
  while (bench.h.now_time() < start + 4 * kUs) bench.run(16);
  bench.set_link_enable(full_mask);
  LinkDriver& link = bench.h.links[late_link];
  int64_t first_time = link.start_time + 50 * kNs;
  std::vector<ScanSingle> kept;
  for (const auto& single : late_singles) {
    if (single.raw_time >= first_time) kept.push_back(single);
  }
  bench.queue(kept);

  // its singles before M at the start are late, and the rest of its lag is inside the bound
  bench.drain();
  bench.model->finish();
  size_t late = 0, kept_singles = 0;
  for (const auto& single : bench.model->singles()) {
    if (single.link != late_link) continue;
    late += single.fate == fc::Fate::kLate;
    kept_singles += single.fate == fc::Fate::kKept;
  }
  if (!kept_singles) fail("the enabled link kept none of its singles");
  const fc::Warnings& warnings = bench.model->warnings();
  if (warnings.epoch_ambiguous || warnings.reorder_overflow_possible ||
      warnings.reference_loss_ambiguous || warnings.unwritten_table_entries) {
    fail("link_enable stimulus outside what the model can predict");
  }
  CheckOptions options;
  options.require_clean_model = false;
  bench.check(options);
  std::string summary = bench.summary;
  if (!late) fail("no single of the enabled link fell below its floor");
  return summary + " late=" + std::to_string(late);
}

// one dead link and one link filling its FIFO

std::string test_all_full_silent(const TestArgs& args) {
  Bench bench(args.seed, 2);
  bench.start();
  auto& generator = bench.generator;
  std::vector<ScanSingle> singles;
  for (int i = 0; i < 128; i++) {
    int64_t t = (i / 2) * (1500 * kNs / 64) + (i % 2) * 2 * kNs;
    singles.push_back(
        generator.make_single(0, local_index((i * 5) % 64, i % 16), t, 500 + (i % 7) * 5));
  }
  sort_by_raw(singles);
  fc::Bank bank = list_bank();
  bank.radial = 256;
  configure(bench, bank, singles);
  bench.set_skews(0);

  // link 1 is enabled and never sends a beat
  bench.apb.write(regs::kLinkEnable, 0x3);
  bench.model->set_link_enable(0x3);
  bench.link_mask = 0x3;
  bench.h.links[0].start(bench.h.now_time() + cycles_to_lsb(Bench::kEnableCycles));
  shift_times(singles, bench.h.now_time() + cycles_to_lsb(Bench::kEnableCycles) + 200 * kNs);
  bench.queue(singles);

  CheckOptions options;
  options.latency_target = false;
  return finish(bench, options);
}

// one line of the histogram hit every few nanoseconds, so increments meet fills in flight

std::string test_hist_inflight(const TestArgs& args) {
  const uint32_t mask = 1u << 0 | 1u << 16;
  Bench bench(args.seed, 2);
  bench.start();
  auto& generator = bench.generator;
  std::uniform_int_distribution<int> dt(-190, 190);
  std::vector<ScanSingle> singles;
  for (int i = 0; i < 400; i++) {
    int64_t t = i * 25 * kNs;
    bool second = i % 5 == 4;
    uint32_t local_a = second ? local_index(12, 2) : local_index(30, 5);
    uint32_t local_b = second ? local_index(40, 13) : local_index(31, 9);
    singles.push_back(generator.make_single(0, local_a, t, 511));
    singles.push_back(generator.make_single(16, local_b, t + dt(generator.rng()), 505));
  }
  sort_by_raw(singles);

  fc::Bank bank = scan_bank();
  bank.radial = 256;
  configure(bench, bank, singles);
  bench.set_skews(0);
  bench.h.links[16].skew = 300 * kNs;
  bench.set_link_enable(mask);
  shift_times(singles, bench.scan_start());
  size_t preset = preset_saturation(bench, singles, bank, mask, 3);
  bench.queue(singles);
  std::string summary = finish(bench);
  if (!preset || bench.last_global[regs::kCntHistSaturations] == 0) {
    fail("no histogram counter saturated");
  }
  return summary + " saturated=" + std::to_string(bench.last_global[regs::kCntHistSaturations]);
}

// a switch armed after T has passed, which fires at once with a cut the block chooses

std::string test_late_arm(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = mask_of(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = scan(bench, scan_config(100, 12, mask));
  fc::Bank bank = scan_bank();
  bank.control = 0x300;
  configure(bench, bank, singles);
  fc::Bank next = bank;
  next.window = 384;
  bench.write_shadow_bank(next);
  bench.set_skews(1000 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  bench.queue(singles);

  // arm 6 us into the scan with T 4 us behind, far past every floor
  while (bench.h.now_time() < start + bench.max_skew() + 6 * kUs) bench.run(16);
  uint64_t time = static_cast<uint64_t>(start + 2 * kUs) & kTimeMask;
  bench.arm_switch(time, regs::kArmGate, 9);
  for (int poll = 0; poll < 64 && (bench.apb.read(regs::kStatus) & regs::kStatusArmed); poll++) {
  }
  uint64_t cut = bench.apb.read(regs::kCutTimeLo) |
                 (static_cast<uint64_t>(bench.apb.read(regs::kCutTimeHi) & 0xFFFF) << 32);
  uint32_t status = bench.apb.read(regs::kStatus);
  if (!(status & regs::kStatusLate)) fail("late switch not shown in STATUS");

  // the block picks the cut, so the model takes it once it is shown to be plausible
  int64_t lead = static_cast<int64_t>((cut - time) & kTimeMask);
  if (lead <= 0 || lead > 6 * kUs) {
    fail("late cut time " + std::to_string(cut) + " is not shortly after T " +
         std::to_string(time) + ", merge near " +
         std::to_string((bench.h.now_time() - bench.max_skew()) & kTimeMask));
  }
  bench.model->set_late_cut(0, cut);
  CheckOptions options;
  options.require_clean_model = false;
  bench.drain();
  bench.model->finish();
  const fc::Warnings& warnings = bench.model->warnings();
  if (warnings.epoch_ambiguous > 1 || warnings.late_ambiguous || warnings.unwritten_table_entries) {
    fail("late_arm stimulus outside what the model can predict");
  }
  bench.check(options);
  check_irq(bench, regs::kIrqLateArm, true, "late arm");
  return bench.summary;
}

// an epoch and frame switch with a table swap, and a pair whose singles straddle T

std::string test_epoch_switch(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = mask_of(links);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = scan(bench, scan_config(340, 10, mask));

  // the straddling pair uses two crystals whose time offsets nearly agree
  auto& generator = bench.generator;
  int link_a = 0, link_b = 16 % 32;
  uint32_t local_a = local_index(30, 3), local_b = 0;
  int offset_a = generator.calibration(static_cast<uint32_t>(link_a) * 1024 + local_a).time_offset;
  for (int ring = 20; ring < 44 && !local_b; ring++) {
    uint32_t candidate = local_index(ring, 9);
    int offset_b =
        generator.calibration(static_cast<uint32_t>(link_b) * 1024 + candidate).time_offset;
    if (std::abs(offset_b - offset_a) < 100) local_b = candidate;
  }
  if (!local_b) fail("no crystal pair for the straddling pair");
  std::vector<ScanSingle> pair = {generator.make_single(link_a, local_a, 0, 511),
                                  generator.make_single(link_b, local_b, 0, 511)};

  // prompts are histogrammed in both frames, well above the histogram's 40 M/s design point,
  // so the block back-pressures its links and the latency target does not apply
  fc::Bank old_bank = scan_bank(fc::kTakeAll);
  fc::Bank new_bank = scan_bank(fc::kHighestEnergy);
  old_bank.control = 0x700 | fc::kTakeAll;
  new_bank.control = 0x700 | fc::kHighestEnergy;
  new_bank.window = 320;
  new_bank.delay = 12800;
  new_bank.hist_prompt_base = kHistPromptBase + 0x4000000;
  new_bank.hist_delayed_base = kHistDelayedBase + 0x4000000;
  new_bank.tof_bins = 8;
  new_bank.tof_recip = 65536 / 50;

  std::vector<ScanSingle> all = singles;
  all.insert(all.end(), pair.begin(), pair.end());
  configure(bench, old_bank, all);
  bench.write_shadow_bank(new_bank);

  // the other table bank keeps the time offsets and moves the energy scale
  std::vector<std::pair<uint32_t, uint64_t>> swapped;
  for (const auto& [crystal, entry] : generator.table_for(all)) {
    CalibrationEntry moved = generator.calibration(crystal);
    moved.energy_offset += 12;
    moved.lower = 1650;
    swapped.push_back({crystal, moved.encode()});
  }
  bench.apb.load_table(false, swapped);
  for (const auto& [crystal, entry] : swapped) bench.model->set_table(fc::kShadow, crystal, entry);

  bench.set_skews(kFullSkew);
  set_time(bench, 0x0000654321000000LL);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  int64_t cut = start + 6 * kUs;

  // raw times T - 40 and T + 40
  pair[0].raw_time = cut - 40;
  pair[0].true_time = cut - 40 + offset_a;
  pair[1].raw_time = cut + 40;
  pair[1].true_time = cut + 40 + generator.calibration(pair[1].crystal()).time_offset;
  singles.insert(singles.end(), pair.begin(), pair.end());
  sort_by_raw(singles);

  bench.arm_switch(static_cast<uint64_t>(cut) & kTimeMask,
                   regs::kArmTableSwap | regs::kArmNewFrame | regs::kArmGate, 3);
  bench.apb.write_refused(regs::kShadowBank + regs::kBankWindow, 256);
  bench.apb.write_refused(regs::kSwitchArm, regs::kArmGate);
  bench.queue(singles);
  CheckOptions options;
  options.latency_target = false;
  std::string summary = finish(bench, options);

  const auto& switches = bench.model->switches();
  if (switches.empty() || !switches[0].fired || switches[0].late)
    fail("switch did not fire on time");
  uint64_t cut_read = bench.apb.read(regs::kCutTimeLo) |
                      (static_cast<uint64_t>(bench.apb.read(regs::kCutTimeHi) & 0xFFFF) << 32);
  if (cut_read != (static_cast<uint64_t>(cut) & kTimeMask)) fail("CUT_TIME is not T");
  return summary;
}

// one link at exactly the skew bound and two past it, against a leader with a heartbeat every
// 16 ns. M lags the ports by Lag cycles (about 26 ns), so the link 4 ns past the bound keeps its
// singles, and the link 34 ns past loses those that meet a leader heartbeat in time.

std::string test_skew_bound(const TestArgs& args) {
  const int leader = 0, at_bound = 8, near = 16, past = 24;
  const uint32_t mask = 1u << leader | 1u << at_bound | 1u << near | 1u << past;
  const int64_t grid = 16 * kNs;
  Bench bench(args.seed, 4);
  bench.generator.realistic_calibration = false;
  bench.start();
  auto& generator = bench.generator;
  auto& rng = generator.rng();

  // offsets from the leader's first heartbeat, less S; singles of the bounded link sit on the grid
  std::vector<ScanSingle> singles;
  std::bernoulli_distribution on_grid(0.3);
  std::exponential_distribution<double> gap(1.0 / (50.0 * kNs));
  std::uniform_int_distribution<int> ring(0, 63), offset(0, 15);
  std::normal_distribution<double> energy(511.0, 20.0);
  const int64_t first = 32 * grid, last = 20 * kUs;
  for (int64_t t = first; t < last; t += grid) {
    if (on_grid(rng)) {
      singles.push_back(generator.make_single(at_bound, local_index(ring(rng), offset(rng)), t,
                                              energy(rng)));
    }
  }
  for (int link : {near, past}) {
    for (double t = first + gap(rng); t < last; t += gap(rng)) {
      singles.push_back(generator.make_single(link, local_index(ring(rng), offset(rng)),
                                              static_cast<int64_t>(t), energy(rng)));
    }
  }
  sort_by_raw(singles);
  configure(bench, list_bank(), singles);

  // each link lags by one cycle more than its name says, so that a single of the bounded link
  // arrives in the cycle after the leader's heartbeat of its own time plus S
  bench.set_skews(0);
  const int64_t cycle = cycles_to_lsb(1) + 10;
  bench.h.links[at_bound].skew = kSkewBound + cycle;
  bench.h.links[near].skew = kSkewBound + cycle + 4 * kNs;
  bench.h.links[past].skew = kSkewBound + cycle + 34 * kNs;
  bench.h.links[leader].heartbeat_min = grid;
  bench.h.links[leader].heartbeat_max = grid;
  bench.set_link_enable(mask);
  shift_times(singles, bench.h.links[leader].start_time - kSkewBound);
  bench.queue(singles);

  CheckOptions options;
  options.latency_target = false;
  std::string summary = finish(bench, options);

  std::map<int, size_t> total, late;
  std::map<int, int64_t> widest;
  for (const auto& single : bench.model->singles()) {
    total[single.link]++;
    late[single.link] += single.fate == fc::Fate::kLate;
    if (single.fate != fc::Fate::kKept && single.fate != fc::Fate::kLate) {
      fail(std::string("single dropped as ") + fc::fate_name(single.fate));
    }
    if (!single.skew_valid) fail("single without a delivered time before it");
    if (!widest.count(single.link) || single.skew > widest[single.link]) {
      widest[single.link] = single.skew;
    }
    if (single.link == at_bound && single.skew != kSkewBound) {
      fail("single of the bounded link at skew " + std::to_string(single.skew) + " LSB, not S");
    }
  }
  for (size_t seq = 0; seq < bench.port_skew.size(); seq++) {
    if (bench.h.beat_log[seq].link == at_bound && bench.port_skew[seq] != Bench::kNoSkew &&
        bench.port_skew[seq] != kSkewBound) {
      fail("testbench measured the bounded link at " + std::to_string(bench.port_skew[seq]) +
           " LSB");
    }
  }
  if (late[at_bound]) fail("a single at the skew bound is late");
  if (late[near]) fail("the model drops a single 4 ns past the bound");
  if (widest[near] <= kSkewBound) fail("the link 4 ns past the bound never exceeds it");
  if (!late[past] || late[past] == total[past]) {
    fail("the link 34 ns past the bound loses " + std::to_string(late[past]) + " of " +
         std::to_string(total[past]) + " singles, not a part");
  }
  if (bench.last_link_loss[past] != late[past] || bench.last_global[regs::kCntLate] != late[past]) {
    fail("late count differs from the model");
  }
  char text[160];
  std::snprintf(text, sizeof text,
                " late %zu of %zu at S + 34 ns, widest skew S + %.1f ns and S + %.1f ns",
                late[past], total[past], static_cast<double>(widest[near] - kSkewBound) / kNs,
                static_cast<double>(widest[past] - kSkewBound) / kNs);
  return summary + text;
}

// a corrupted heartbeat 1 ms ahead at full rate is a forward jump and costs only itself

std::string test_heartbeat_ahead(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = mask_of(links);
  const int corrupt = 32 / links * (links / 2 - 1);
  Bench bench(args.seed, links);
  bench.start();
  auto singles = scan(bench, scan_config(340, 12, mask));
  fc::Bank bank = scan_bank();
  bank.control = 0x300;
  configure(bench, bank, singles);
  bench.set_skews(1000 * kNs);
  start_scan(bench, singles, mask);

  LinkDriver& link = bench.h.links[corrupt];
  const size_t position = link.queue.size() / 2;
  if (position < 20) fail("the corrupted link has too few singles");
  LinkBeat beat = link.queue[position];
  beat.kind = BeatKind::kRaw;
  beat.source = -1;
  beat.data = uint64_t{1} << 62 | (static_cast<uint64_t>(beat.time + 1000 * kUs) & kTimeMask);
  link.queue.insert(link.queue.begin() + static_cast<long>(position), beat);

  std::string summary = finish(bench);
  const auto& counters = bench.last_global;
  if (counters[regs::kCntOutOfOrder] != 1) fail("COUNT[4] is not one forward jump");
  if (bench.last_link_loss[corrupt] != 1) fail("the corrupted link lost more than its heartbeat");
  size_t dropped = 0;
  for (const auto& single : bench.model->singles()) {
    dropped += single.fate == fc::Fate::kLate || single.fate == fc::Fate::kNoReference ||
               single.fate == fc::Fate::kOutOfOrder || single.fate == fc::Fate::kForwardJump;
  }
  if (dropped) fail("the model drops " + std::to_string(dropped) + " singles around the heartbeat");
  for (unsigned index : {regs::kCntLate, regs::kCntNoReference}) {
    if (counters[index]) fail("COUNT[" + std::to_string(index) + "] is not zero");
  }
  check_irq(bench, regs::kIrqLinkError, true, "link error");
  char text[64];
  std::snprintf(text, sizeof text, " rate %.0f Mcps", singles.size() / 12.0);
  return summary + text;
}

// a module whose clock really jumps ahead loses up to 16 beats as forward jumps and then its
// singles up to its next heartbeat, after which M follows it. A jump within the skew bound costs
// the other links nothing, and after a jump past it their singles are late while they trail the
// new M by more than S, which for a module that stays ahead is the rest of the scan.

std::string run_jump(const TestArgs& args, int64_t jump) {
  int links = args.links ? args.links : 32;
  uint32_t mask = mask_of(links);
  const int jumping = 32 / links * (links / 2 + 1) % 32;
  Bench bench(args.seed, links);
  bench.start();
  auto singles = scan(bench, scan_config(100, 16, mask));
  fc::Bank bank = scan_bank();
  bank.control = 0x300;
  configure(bench, bank, singles);
  bench.set_skews(500 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);

  // the module stamps its singles after the jump with the new time
  LinkDriver& link = bench.h.links[jumping];
  link.jump_from = start + 4 * kUs;
  link.jump = jump;
  for (auto& single : singles) {
    if (single.link == jumping && single.raw_time >= link.jump_from) {
      single.raw_time += jump;
      single.true_time += jump;
    }
  }
  sort_by_raw(singles);
  bench.queue(singles);

  CheckOptions options;
  options.latency_target = false;
  std::string summary = finish(bench, options);

  // the jumping link loses only beats in the first 2 us after its jump
  const uint64_t jump_cycle = lsb_to_cycles(link.jump_from + link.skew - bench.h.time_base);
  const uint64_t recovered = jump_cycle + lsb_to_cycles(2 * kUs);
  size_t unreferenced = 0, late = 0;
  for (const auto& single : bench.model->singles()) {
    bool lost = single.fate == fc::Fate::kLate || single.fate == fc::Fate::kNoReference ||
                single.fate == fc::Fate::kForwardJump || single.fate == fc::Fate::kOutOfOrder;
    unreferenced += single.fate == fc::Fate::kNoReference;
    late += single.fate == fc::Fate::kLate;
    if (single.link == jumping && lost &&
        (single.fate == fc::Fate::kLate || single.fate == fc::Fate::kOutOfOrder ||
         single.cycle + 1 < jump_cycle || single.cycle >= recovered)) {
      fail(std::string("single of the jumping link dropped as ") + fc::fate_name(single.fate) +
           " outside its recovery");
    }
    if (single.link != jumping && lost && jump < kSkewBound) {
      fail(std::string("single of another link dropped as ") + fc::fate_name(single.fate));
    }
  }
  const auto& counters = bench.last_global;
  uint32_t forward = counters[regs::kCntOutOfOrder];
  if (forward == 0 || forward > fc::kForwardJumpLimit) {
    fail("forward jumps " + std::to_string(forward) + ", not 1 to 16");
  }
  if (jump > kSkewBound && !late) fail("no single of the other links was late after the jump");
  return summary + " forward=" + std::to_string(forward) +
         " unreferenced=" + std::to_string(unreferenced) + " late=" + std::to_string(late);
}

std::string test_heartbeat_jump(const TestArgs& args) { return run_jump(args, 1000 * kNs); }

std::string test_heartbeat_jump_far(const TestArgs& args) { return run_jump(args, 3000 * kNs); }

// a burst fills one link's FIFO while the other link is silent, so every cycle is a stall cycle
// and M runs ahead of every delivered time. When the silent link resumes, its singles below M - S
// are late although they are within S of the delivered times. Once the backlogged link catches up
// with M - S its backlog ends, and any of its queued singles that the stall advance has carried M
// past are late as well.

std::string test_stall_advance(const TestArgs& args) {
  const int bursting = 0, silent = 16;
  const uint32_t mask = 1u << bursting | 1u << silent;
  Bench bench(args.seed, 2);
  bench.generator.realistic_calibration = false;
  bench.start();
  auto& generator = bench.generator;
  auto& rng = generator.rng();
  std::uniform_int_distribution<int> ring(0, 63), offset(0, 15);
  std::normal_distribution<double> energy(511.0, 20.0);
  std::exponential_distribution<double> gap(1.0 / (40.0 * kNs));
  std::vector<ScanSingle> singles;
  for (int i = 0; i < 1500; i++) {
    singles.push_back(generator.make_single(bursting, local_index(ring(rng), offset(rng)),
                                            1 * kUs + i * kNs, energy(rng)));
  }
  for (double t = gap(rng); t < 8 * kUs; t += gap(rng)) {
    singles.push_back(generator.make_single(silent, local_index(ring(rng), offset(rng)),
                                            static_cast<int64_t>(t), energy(rng)));
  }
  sort_by_raw(singles);
  configure(bench, list_bank(), singles);
  bench.set_skews(0);
  LinkDriver& link = bench.h.links[silent];
  link.skew = kSkewBound - 500 * kNs;
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  link.silent_from = link.start_time;
  link.silent_until = start + 2500 * kNs - link.skew;
  bench.queue(singles);

  CheckOptions options;
  options.latency_target = false;
  std::string summary = finish(bench, options);
  if (bench.h.stalled_cycles == 0 || bench.model->stall_cycles() == 0) {
    fail("the burst never filled its FIFO");
  }

  // every single is accepted once at its link
  std::vector<int> accepted(singles.size(), 0);
  std::map<int, size_t> sent;
  for (const auto& beat : bench.h.beat_log) {
    if (beat.source < 0) continue;
    accepted[static_cast<size_t>(beat.source)]++;
    sent[beat.link]++;
  }
  if (std::count(accepted.begin(), accepted.end(), 1) != static_cast<long>(singles.size())) {
    fail("a single was not accepted exactly once");
  }

  // the model keeps each single or drops it as late, and nothing else
  std::map<int, size_t> kept, late;
  size_t within = 0;
  for (const auto& single : bench.model->singles()) {
    switch (single.fate) {
      case fc::Fate::kLate:
        late[single.link]++;
        within += single.link == silent && single.skew_valid && single.skew <= kSkewBound;
        break;
      case fc::Fate::kKept:
      case fc::Fate::kDead:
      case fc::Fate::kPileup:
      case fc::Fate::kEnergyWindow:
        kept[single.link]++;
        break;
      default:
        fail(std::string("single dropped as ") + fc::fate_name(single.fate));
    }
  }

  // The block's link counters must account for every single sent, whatever the model says, so
  // a single lost without its count fails here even where the model loses it too.
  for (int index : {bursting, silent}) {
    const std::string name = index == bursting ? "backlogged link" : "silent link";
    if (kept[index] + late[index] != sent[index]) fail("the model lost a single of the " + name);
    if (bench.last_link_singles[index] + bench.last_link_loss[index] != sent[index]) {
      fail("the " + name + " sent " + std::to_string(sent[index]) + " singles, and " +
           std::to_string(bench.last_link_singles[index]) + " accepted and " +
           std::to_string(bench.last_link_loss[index]) + " lost are counted");
    }
    if (bench.last_link_singles[index] != kept[index] ||
        bench.last_link_loss[index] != late[index]) {
      fail("the " + name + " loses " + std::to_string(bench.last_link_loss[index]) +
           " singles, the model " + std::to_string(late[index]) + " late");
    }
  }
  if (bench.last_global[regs::kCntLate] != late[bursting] + late[silent]) {
    fail("COUNT[3] differs from the late singles of the model");
  }
  if (!within) fail("no late single within the bound of the delivered times");
  return summary + " stall cycles=" + std::to_string(bench.model->stall_cycles()) +
         " late=" + std::to_string(late[silent]) + " within the bound=" + std::to_string(within) +
         " late on the backlogged link=" + std::to_string(late[bursting]);
}

// the bursting link of stall_advance leaves tvalid low for one cycle after every release
std::string test_backlog_bubble(const TestArgs& args) {
  const int bursting = 0, silent = 16;
  const uint32_t mask = 1u << bursting | 1u << silent;
  Bench bench(args.seed, 2);
  bench.generator.realistic_calibration = false;
  bench.start();
  auto& generator = bench.generator;
  auto& rng = generator.rng();
  std::uniform_int_distribution<int> ring(0, 63), offset(0, 15);
  std::normal_distribution<double> energy(511.0, 20.0);
  std::exponential_distribution<double> gap(1.0 / (40.0 * kNs));
  std::vector<ScanSingle> singles;
  for (int i = 0; i < 1500; i++) {
    singles.push_back(generator.make_single(bursting, local_index(ring(rng), offset(rng)),
                                            1 * kUs + i * kNs, energy(rng)));
  }
  for (double t = gap(rng); t < 8 * kUs; t += gap(rng)) {
    singles.push_back(generator.make_single(silent, local_index(ring(rng), offset(rng)),
                                            static_cast<int64_t>(t), energy(rng)));
  }
  sort_by_raw(singles);
  configure(bench, list_bank(), singles);
  bench.set_skews(0);
  LinkDriver& link = bench.h.links[silent];
  link.skew = kSkewBound - 500 * kNs;
  bench.h.links[bursting].bubble_after_hold = true;
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  shift_times(singles, start);
  link.silent_from = link.start_time;
  link.silent_until = start + 2500 * kNs - link.skew;
  bench.queue(singles);

  CheckOptions options;
  options.latency_target = false;
  std::string summary = finish(bench, options);
  if (bench.h.stalled_cycles == 0) fail("the burst never filled its FIFO");
  const uint64_t bubbles = bench.h.links[bursting].bubbles;
  if (bubbles == 0) fail("no bubble after a release");
  size_t late = 0;
  for (const auto& single : bench.model->singles()) {
    late += single.link == bursting && single.fate == fc::Fate::kLate;
  }
  return summary + " bubbles=" + std::to_string(bubbles) + " late on the burst=" +
         std::to_string(late);
}

}  // namespace

// tests kept in their own files, linked in when present
__attribute__((weak)) void add_switch_tests(std::map<std::string, TestBody>& registry);
__attribute__((weak)) void add_hist_tests(std::map<std::string, TestBody>& registry);
__attribute__((weak)) void add_status_tests(std::map<std::string, TestBody>& registry);
__attribute__((weak)) void add_reorder_tests(std::map<std::string, TestBody>& registry);
__attribute__((weak)) void add_release_tests(std::map<std::string, TestBody>& registry);
__attribute__((weak)) void add_stress_tests(std::map<std::string, TestBody>& registry);
__attribute__((weak)) void add_ring_tests(std::map<std::string, TestBody>& registry);
__attribute__((weak)) void add_banks_tests(std::map<std::string, TestBody>& registry);

const std::map<std::string, TestBody>& test_registry() {
  static std::map<std::string, TestBody> tests = {
      {"smoke", test_smoke},
      {"window_edge", test_window_edge},
      {"multiples", test_multiples},
      {"scan_random", test_scan_random},
      {"silent_link", test_silent_link},
      {"hot_link_wrap", test_hot_link_wrap},
      {"time_high", test_time_high},
      {"out_of_order", test_out_of_order},
      {"reset_mid", test_reset_mid},
      {"ring_full", test_ring_full},
      {"axi_errors", test_axi_errors},
      {"link_enable", test_link_enable},
      {"all_full_silent", test_all_full_silent},
      {"rate_340", test_rate_340},
      {"epoch_switch", test_epoch_switch},
      {"hist_inflight", test_hist_inflight},
      {"late_arm", test_late_arm},
      {"randoms_only", test_randoms_only},
      {"overload", test_overload},
      {"skew_bound", test_skew_bound},
      {"heartbeat_ahead", test_heartbeat_ahead},
      {"heartbeat_jump", test_heartbeat_jump},
      {"heartbeat_jump_far", test_heartbeat_jump_far},
      {"stall_advance", test_stall_advance},
      {"backlog_bubble", test_backlog_bubble},
  };
  static bool added = false;
  if (!added) {
    for (auto add : {add_switch_tests, add_hist_tests, add_status_tests, add_reorder_tests,
                     add_release_tests, add_stress_tests, add_ring_tests, add_banks_tests}) {
      if (add) add(tests);
    }
    added = true;
  }
  return tests;
}
