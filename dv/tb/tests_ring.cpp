#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "bench.h"
#include "tests.h"

namespace {

constexpr uint64_t kRingBase = 0x0010000000ull;
constexpr uint32_t kRingSize = 64 * 1024;
constexpr int64_t kNs = kLsbPerNs;
constexpr uint64_t kLapBit = uint64_t{1} << 61;
constexpr uint64_t kPoison = 0xDEADBEEFFEEDFACEull;

// a write issued just before a restart can still reach W this many cycles later
constexpr uint64_t kIssueSlack = 40;

uint32_t mask_of(int links) {
  uint32_t mask = 0;
  for (int i = 0; i < links; i++) mask |= 1u << (i * 32 / links);
  return mask;
}

struct RingSetting {
  uint64_t base;
  uint32_t size;
  uint64_t cycle;
};

class RestartWatch {
 public:
  explicit RestartWatch(Bench& bench) : bench_(bench) {}

  // ring in use from the current cycle on
  void restart(uint64_t base, uint32_t size) {
    settings.push_back({base, size, bench_.h.cycle});
    offset_ = 0;
    lap_ = false;
    freed_ = 0;
    records.clear();
  }

  void poll() {
    const RingSetting& ring = settings.back();
    uint32_t write = bench_.apb.read(regs::kRingWrite);
    bool lap = (write >> 31) & 1;
    uint32_t offset = write & 0x7FFFFFFFu;
    if (offset >= ring.size || (offset & 7)) {
      fail(text("RING_WRITE 0x%08llx outside a ring of %llu bytes", write, ring.size));
    }

    // forward by at most one ring, because every poll frees what it read
    uint32_t before = (lap_ ? ring.size : 0u) + offset_;
    uint32_t after = (lap ? ring.size : 0u) + offset;
    uint32_t step = (after + 2 * ring.size - before) % (2 * ring.size);
    if (step > ring.size) {
      fail(text("RING_WRITE moved back from 0x%llx to 0x%llx", before, after));
    }

    while (offset_ != offset || lap_ != lap) {
      uint64_t addr = ring.base + offset_;
      uint64_t data = bench_.h.memory.read_u64(addr);
      if (data == kPoison) fail(text("published slot 0x%llx still holds poison", addr));
      const SlotWrite* slot = bench_.h.memory.slot(addr);
      if (!slot || slot->w_cycle < ring.cycle) {
        fail(text("published slot 0x%llx was not written since the restart", addr));
      }
      if (((data >> 61) & 1) != (lap_ ? 1u : 0u)) {
        fail(text("record at ring offset 0x%llx has the wrong lap bit", offset_));
      }
      RingRecord record;
      record.data = data;
      record.slot_addr = addr;
      record.w_cycle = slot->w_cycle;
      record.read_cycle = bench_.h.cycle;
      record.write_error = slot->resp != 0;
      records.push_back(record);
      offset_ += 8;
      if (offset_ == ring.size) {
        offset_ = 0;
        lap_ = !lap_;
      }
    }
    uint32_t position = (lap_ ? 0x80000000u : 0u) | offset_;
    if (position != freed_) {
      bench_.apb.write(regs::kRingRead, position);
      freed_ = position;
    }
  }

  void run(uint64_t cycles, uint64_t interval) {
    uint64_t end = bench_.h.cycle + cycles;
    while (bench_.h.cycle < end) {
      bench_.h.step();
      if (bench_.h.cycle % interval == 0) poll();
    }
  }

  // every list-mode write lies in a ring that was valid shortly before its W beat
  void check_writes() const {
    const auto& writes = bench_.h.memory.list_writes;
    for (const auto& write : writes) {
      bool inside = false;
      for (size_t k = 0; k < settings.size() && !inside; k++) {
        uint64_t until = k + 1 < settings.size() ? settings[k + 1].cycle + kIssueSlack : UINT64_MAX;
        if (write.cycle < settings[k].cycle || write.cycle > until) continue;
        inside = write.addr >= settings[k].base &&
                 write.addr + 32 <= settings[k].base + settings[k].size;
      }
      if (!inside) {
        fail(text("list-mode write at 0x%llx in cycle %llu lies in no valid ring", write.addr,
                  write.cycle));
      }
    }
  }

  std::vector<RingSetting> settings;
  std::vector<RingRecord> records;

 private:
  template <typename... Args>
  static std::string text(const char* format, Args... args) {
    char buffer[160];
    std::snprintf(buffer, sizeof buffer, format, static_cast<unsigned long long>(args)...);
    return buffer;
  }

  Bench& bench_;
  uint32_t offset_ = 0;
  bool lap_ = false;
  uint32_t freed_ = 0;
};

void poison(Bench& bench, uint64_t base, uint32_t size) {
  for (uint64_t addr = base; addr < base + size; addr += 8) bench.h.memory.write_u64(addr, kPoison);
}

unsigned kind_of(uint64_t word) {
  unsigned kind = static_cast<unsigned>((word & ~kLapBit) >> 62);
  if (kind > fc::kRecDelayed) fail("marker record in a scan without switches");
  return kind;
}

// The first ring holds a prefix of the model records and the new ring a run that reaches their
// end, with nothing repeated between them. Returns the number passed over at the restarts.
size_t check_order(const std::vector<uint64_t>& expected, const std::vector<uint64_t>& first_ring,
                   const std::vector<uint64_t>& new_ring, const std::string& kind) {
  for (size_t i = 0; i < first_ring.size(); i++) {
    if (i >= expected.size() || first_ring[i] != expected[i]) {
      fail(kind + " record " + std::to_string(i) + " of the first ring differs from the model");
    }
  }
  if (new_ring.empty()) {
    if (first_ring.size() == expected.size()) return 0;
    fail("no " + kind + " record in the new ring");
  }
  auto found = std::find(expected.begin() + static_cast<long>(first_ring.size()), expected.end(),
                         new_ring.front());
  if (found == expected.end()) {
    fail("first " + kind + " record of the new ring is not a later model record");
  }
  size_t first = static_cast<size_t>(found - expected.begin());
  for (size_t i = 0; i < new_ring.size(); i++) {
    if (first + i >= expected.size() || new_ring[i] != expected[first + i]) {
      fail(kind + " record " + std::to_string(i) + " of the new ring is out of order or repeated");
    }
  }
  if (first + new_ring.size() != expected.size()) {
    fail(std::to_string(expected.size() - first - new_ring.size()) + " " + kind +
         " records missing at the end of the new ring");
  }
  return first - first_ring.size();
}

// The ring is moved to a new base and size in mid-scan by three back-to-back register writes,
// each of which restarts it, and on even seeds twice more within one memory round trip. Writes
// that are outstanding across the restarts answer with SLVERR, and their errors must be counted
// although nothing of them is published.

std::string test_ring_restart(const TestArgs& args) {
  const int links = args.links ? args.links : 16;
  const uint32_t mask = mask_of(links);
  Bench bench(args.seed, links);
  bench.start();

  ScanConfig config;
  config.rate_mcps = 250;
  config.duration_us = 20;
  config.link_mask = mask;
  Source point;
  point.x0 = 4;
  point.y0 = -6;
  config.sources.push_back(point);
  Source line;
  line.line = true;
  line.x0 = -12;
  line.y0 = -8;
  line.z0 = -3;
  line.x1 = 14;
  line.y1 = 10;
  line.z1 = 3;
  config.sources.push_back(line);
  auto singles = bench.generator.generate(config, 0);

  fc::Bank bank;
  bank.control = 0x300;
  bank.radial = 256;
  bench.set_globals(128000, 64, 43);
  bench.write_active_bank(bank);
  bench.load_table(singles);
  bench.setup_ring(kRingBase, kRingSize);
  bench.set_skews(600 * kNs);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  for (auto& single : singles) {
    single.raw_time += start;
    single.true_time += start;
  }
  bench.queue(singles);

  // rings in order of use
  const bool repeat = args.seed % 2 == 0;
  const uint64_t final_base = 0x0130000000ull + (args.seed << 20);
  const uint32_t final_size = 16 * 1024 << (args.seed % 2);
  const uint64_t low_only = (kRingBase & ~0xFFFFFFFFull) | (final_base & 0xFFFFFFFFull);
  const uint32_t spare_size = args.seed % 4 ? 8 * 1024 : kRingSize;
  const uint64_t spare_base = final_base + 0x80000;
  for (const auto& [base, size] : std::vector<std::pair<uint64_t, uint32_t>>{
           {low_only, kRingSize}, {final_base, kRingSize}, {final_base, final_size},
           {final_base, spare_size}, {spare_base, spare_size}}) {
    poison(bench, base, size);
  }
  auto& memory = bench.h.memory;
  memory.error_ranges.push_back({low_only, low_only + kRingSize, 2, true, false});
  memory.error_ranges.push_back({final_base + final_size, final_base + kRingSize, 2, true, false});

  // steady traffic into the first ring
  RestartWatch watch(bench);
  watch.settings.push_back({kRingBase, kRingSize, 0});
  while (memory.list_writes.size() < 300) {
    bench.run(64);
    if (bench.h.cycle > 40000) fail("list-mode traffic never started");
  }
  bench.run(2000);

  // The last writes into the first ring fail. The restart comes sooner than the shortest
  // response, so every one of them is still outstanding then.
  memory.error_ranges.push_back({kRingBase, kRingBase + kRingSize, 2, true, false});
  bench.run(60 + 10 * args.seed);
  bench.reader.poll();
  const std::vector<RingRecord> before = bench.reader.records;
  bench.reader.size = 0;

  // move the ring, one restart per register
  bench.apb.write(regs::kRingBaseLo, static_cast<uint32_t>(final_base));
  watch.restart(low_only, kRingSize);
  bench.apb.write(regs::kRingBaseHi, static_cast<uint32_t>(final_base >> 32));
  watch.restart(final_base, kRingSize);
  bench.apb.write(regs::kRingSize, final_size);
  watch.restart(final_base, final_size);
  if (repeat) {
    watch.run(6, 2);
    bench.apb.write(regs::kRingSize, spare_size);
    watch.restart(final_base, spare_size);
    watch.run(60, 3);
    bench.apb.write(regs::kRingBaseLo, static_cast<uint32_t>(spare_base));
    watch.restart(spare_base, spare_size);
  }
  const uint64_t restart_cycle = bench.h.cycle;

  // the new ring through the rest of the scan
  watch.run(4000, 4);
  while ([&] {
    for (const auto& link : bench.h.links) {
      if (link.running && !link.queue.empty()) return true;
    }
    return false;
  }()) {
    watch.run(256, 4);
  }
  watch.run(lsb_to_cycles(bench.max_skew() + 3000 * kNs), 4);
  uint64_t quiet = 0;
  size_t seen = watch.records.size();
  while (quiet < 2000) {
    watch.run(200, 4);
    watch.poll();
    quiet = memory.idle() && watch.records.size() == seen ? quiet + 200 : 0;
    seen = watch.records.size();
  }
  watch.check_writes();

  // failed writes are counted although never published
  const size_t errors = memory.error_responses;
  if (!errors) fail("no failed write was outstanding at the restart");
  bench.reader.records = before;
  bench.reader.records.insert(bench.reader.records.end(), watch.records.begin(),
                              watch.records.end());
  bench.reader.size = final_size;
  CheckOptions options;
  options.records = false;
  options.latency_target = false;
  options.status = false;
  options.skip_counters = {fc::kCntRecords, fc::kCntRecordsLost};
  options.extra_counters = {{fc::kCntRecordsDrop, 0},
                            {fc::kCntHistLost, 0},
                            {fc::kCntAxiError, static_cast<uint32_t>(errors)}};
  bench.check(options);

  // prompts and delayeds keep their own order, and the two interleave freely
  if (watch.records.empty()) fail("nothing published in the new ring");
  std::vector<uint64_t> expected[2], first_ring[2], new_ring[2];
  for (const auto& record : bench.model->records()) {
    if (record.kind > fc::kRecDelayed) fail("the scan produced a marker");
    expected[record.kind].push_back(record.word);
  }
  for (const auto& record : before) {
    first_ring[kind_of(record.data)].push_back(record.data & ~kLapBit);
  }
  for (const auto& record : watch.records) {
    new_ring[kind_of(record.data)].push_back(record.data & ~kLapBit);
    if (record.write_error) fail("the new ring published a write that failed");
  }
  size_t skipped = 0;
  for (int kind = 0; kind < 2; kind++) {
    skipped += check_order(expected[kind], first_ring[kind], new_ring[kind],
                           kind ? "delayed" : "prompt");
  }

  char summary[200];
  std::snprintf(summary, sizeof summary,
                " restarts=%zu first ring=%zu records, new ring=%zu, passed over=%zu, "
                "failed writes=%zu, restart at cycle %llu",
                watch.settings.size() - 1, before.size(), watch.records.size(), skipped, errors,
                static_cast<unsigned long long>(restart_cycle));
  return bench.summary + summary;
}

}  // namespace

void add_ring_tests(std::map<std::string, TestBody>& registry) {
  registry["ring_restart"] = test_ring_restart;
}
