#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "tests.h"

namespace {

constexpr int64_t kNs = kLsbPerNs;
constexpr int64_t kUs = 1000 * kNs;
constexpr uint64_t kRingBase = 0x0030000000ull;
constexpr uint32_t kRingSize = 64 * 1024;
constexpr uint64_t kPromptBase = 0x0200000000ull;
constexpr uint64_t kDelayedBase = 0x0220000000ull;
constexpr int64_t kSkewSpread = 1500 * kNs;

uint32_t even_mask(int links) {
  uint32_t mask = 0;
  for (int i = 0; i < links; i++) mask |= 1u << (i * 32 / links);
  return mask;
}

ScanConfig banks_scan(double rate, double duration_us, uint32_t mask, double pileup) {
  Source point;
  point.x0 = -5;
  point.y0 = 7;
  point.z0 = 1;
  Source line;
  line.line = true;
  line.x0 = -14;
  line.y0 = -9;
  line.z0 = -6;
  line.x1 = 12;
  line.y1 = 10;
  line.z1 = 6;
  ScanConfig config;
  config.rate_mcps = rate;
  config.duration_us = duration_us;
  config.sources = {point, line};
  config.link_mask = mask;
  config.pileup_fraction = pileup;
  return config;
}

void start_scan(Bench& bench, const fc::Bank& bank, std::vector<ScanSingle>& singles,
                uint32_t mask) {
  bench.set_globals(128000, 64, 43);
  bench.write_active_bank(bank);
  bench.load_table(singles);
  bench.setup_ring(kRingBase, kRingSize);
  bench.apb.write(regs::kIrqEnable, 1u << regs::kIrqSwitchDone);
  bench.set_skews(kSkewSpread);
  bench.set_link_enable(mask);
  int64_t start = bench.scan_start();
  for (auto& single : singles) {
    single.raw_time += start;
    single.true_time += start;
  }
  bench.queue(singles);
}

// arms a gate switch whose T every link reaches after the lead
void arm_gate(Bench& bench, unsigned number) {
  int64_t cut = bench.h.now_time() + 600 * kNs;
  bench.arm_switch(static_cast<uint64_t>(cut) & kTimeMask, regs::kArmGate, number);
}

void wait_done(Bench& bench, unsigned number) {
  uint64_t limit = bench.h.cycle + lsb_to_cycles(kSkewSpread + 30 * kUs);
  while (bench.apb.read(regs::kStatus) & regs::kStatusBusy) {
    if (bench.h.cycle > limit) fail("switch " + std::to_string(number) + " not done in 30 us");
    bench.run(16);
  }
}

// One APB transfer, clocked here so that the cycle of its access phase and the first cycle of a
// raised irq_o are known. A bank access must complete in its first access cycle.
struct Access {
  bool error;
  uint32_t data;
  uint64_t cycle;
};

class Clocked {
 public:
  explicit Clocked(Bench& bench) : bench_(bench) {}

  Access transfer(bool write, uint16_t addr, uint32_t data) {
    Harness& h = bench_.h;
    h.apb_sel = true;
    h.apb_enable = false;
    h.apb_write = write;
    h.apb_addr = addr;
    h.apb_wdata = write ? data : 0;
    h.apb_strb = write ? 0xF : 0;
    step();
    h.apb_enable = true;
    step();
    if (!h.apb_done) {
      char text[80];
      std::snprintf(text, sizeof text, "bank %s of 0x%04x took a wait state",
                    write ? "write" : "read", addr);
      fail(text);
    }
    h.apb_sel = false;
    h.apb_enable = false;
    bench_.apb.transfers++;
    return Access{h.apb_error, h.apb_rdata, h.cycle - 1};
  }

  uint32_t read(uint16_t addr) {
    Access access = transfer(false, addr, 0);
    if (access.error) fail("pslverr on a bank read");
    reads++;
    return access.data;
  }

  void step() {
    Harness& h = bench_.h;
    h.step();
    if (h.irq && !irq_seen) {
      irq_seen = true;
      irq_cycle = h.cycle - 1;
    }
  }

  void watch_irq() {
    irq_seen = false;
    irq_cycle = 0;
  }

  bool irq_seen = false;
  uint64_t irq_cycle = 0;
  uint64_t reads = 0;

 private:
  Bench& bench_;
};

// every FOV row and span entry differs from the bank before, so a lost write shows
fc::Bank table_bank(std::mt19937_64& rng, const fc::Bank& before, unsigned control) {
  fc::Bank bank = before;
  bank.control = control;
  bank.radial = 256;
  for (int row = 0; row < 32; row++) {
    uint32_t holes = static_cast<uint32_t>(rng()) & static_cast<uint32_t>(rng()) &
                     static_cast<uint32_t>(rng());
    bank.fov[row] = ~holes;
    if (bank.fov[row] == before.fov[row]) bank.fov[row] ^= 1u << (row ^ 7);
  }
  for (int entry = 0; entry < fc::kSpanEntries; entry++) {
    int difference = std::abs(entry - 63);
    bool valid = difference <= 40 + static_cast<int>(rng() % 20);
    bank.span[entry] = fc::span_entry(valid, static_cast<unsigned>((difference + 2) / 5) & 31,
                                      static_cast<int>(rng() % 64) - 16);
    if (bank.span[entry] == before.span[entry]) bank.span[entry] ^= 1u;
  }
  return bank;
}

void compare_tables(Clocked& clocked, uint16_t window, const fc::Bank& bank, const char* name,
                    unsigned number) {
  for (int row = 0; row < 32; row++) {
    uint32_t word = clocked.read(window + regs::kBankFov + 4 * row);
    if (word != bank.fov[row]) {
      char text[120];
      std::snprintf(text, sizeof text, "after switch %u %s FOV[%d] reads 0x%08x, expected 0x%08x",
                    number, name, row, word, bank.fov[row]);
      fail(text);
    }
  }
  for (int entry = 0; entry < fc::kSpanEntries; entry++) {
    uint32_t word = clocked.read(window + regs::kBankSpan + 4 * entry);
    if (word != bank.span[entry]) {
      char text[120];
      std::snprintf(text, sizeof text, "after switch %u %s SPAN[%d] reads 0x%08x, expected 0x%08x",
                    number, name, entry, word, bank.span[entry]);
      fail(text);
    }
  }
}

// cycle of the first list-mode W beat from index on that holds a gate marker, or 0
uint64_t gate_marker_cycle(const AxiMemory& memory, size_t& index) {
  for (; index < memory.list_writes.size(); index++) {
    const auto& write = memory.list_writes[index];
    for (int slot = 0; slot < 4; slot++) {
      if (((write.strb >> (8 * slot)) & 0xFF) == 0) continue;
      if ((write.data[8 * slot + 7] >> 6) == fc::kRecGate) return write.cycle;
    }
  }
  return 0;
}

// Shadow FOV and SPAN words are written back to back from arming on. Every write is refused until
// the switch is done, so the first one accepted lands in the first or second access cycle after
// switch done, where the copy into the shadow bank was made. With fixed memory latency, switch done
// follows the W beat of the gate marker by a fixed number of cycles, which the first switch
// measures. Later trains are then moved by one cycle where needed, so that their first accepted
// write lands in the access cycle right after switch done.
std::string test_bank_table_copy(const TestArgs& args) {
  constexpr unsigned kSwitches = 6;
  int links = args.links ? args.links : 32;
  uint32_t mask = even_mask(links);
  Bench bench(args.seed, links);
  bench.start();
  std::mt19937_64 rng(args.seed * 7919 + 17);

  std::vector<fc::Bank> banks;
  fc::Bank first;
  first.control = 0x300;
  first.radial = 256;
  banks.push_back(first);
  for (unsigned k = 0; k <= kSwitches; k++) {
    banks.push_back(table_bank(rng, banks.back(), 0x300 | (k % 3)));
  }

  auto singles = bench.generator.generate(banks_scan(150, 4.0 + 4.5 * kSwitches, mask, 0), 0);
  bench.h.memory.response_jitter = 0;
  bench.h.memory.aw_ready_rate = 1.0;
  bench.h.memory.w_ready_rate = 1.0;
  start_scan(bench, banks[0], singles, mask);
  bench.write_shadow_bank(banks[1]);
  bench.run(lsb_to_cycles(1 * kUs));

  Clocked clocked(bench);
  unsigned next_cycle_hits[2] = {0, 0};
  unsigned refused = 0;
  size_t list_index = 0;
  int64_t marker_to_done = -1;
  for (unsigned k = 0; k < kSwitches; k++) {
    const fc::Bank& next = banks[k + 2];
    bool fov = (k % 2) == 0;
    int word = static_cast<int>(fov ? (5 * k + 3) % 32 : (37 * k + 11) % fc::kSpanEntries);
    uint16_t offset = fov ? regs::kBankFov + 4 * word : regs::kBankSpan + 4 * word;
    uint16_t addr = regs::kShadowBank + offset;
    uint32_t data = fov ? next.fov[word] : next.span[word];

    bench.apb.write(regs::kIrqStatus, 1u << regs::kIrqSwitchDone);
    bench.run(4);
    list_index = bench.h.memory.list_writes.size();
    arm_gate(bench, k + 1);
    clocked.watch_irq();

    uint64_t limit = bench.h.cycle + lsb_to_cycles(kSkewSpread + 30 * kUs);
    uint64_t marker_cycle = 0;
    Access access{true, 0, 0};
    while (access.error) {
      if (bench.h.cycle > limit) fail("switch " + std::to_string(k + 1) + " not done in 30 us");
      if (!marker_cycle) {
        marker_cycle = gate_marker_cycle(bench.h.memory, list_index);
        // the next setup phase starts in this cycle, and one must fall on switch done
        if (marker_cycle && marker_to_done >= 0 &&
            (marker_cycle + static_cast<uint64_t>(marker_to_done) - bench.h.cycle) % 2) {
          clocked.step();
        }
      }
      access = clocked.transfer(true, addr, data);
      refused += access.error;
    }
    while (!clocked.irq_seen) clocked.step();

    // irq_o rises two cycles after switch done
    uint64_t done_cycle = clocked.irq_cycle - 2;
    if (access.cycle != done_cycle + 1 && access.cycle != done_cycle + 2) {
      fail("first accepted table write of switch " + std::to_string(k + 1) + " at " +
           std::to_string(static_cast<int64_t>(access.cycle - done_cycle)) +
           " cycles after switch done");
    }
    if (!marker_cycle) fail("no gate marker seen before switch " + std::to_string(k + 1));
    if (marker_to_done < 0) marker_to_done = static_cast<int64_t>(done_cycle - marker_cycle);
    next_cycle_hits[fov] += access.cycle == done_cycle + 1;

    // the rest of the next bank, then both windows read back
    fc::Bank held = banks[k + 1];
    if (fov) {
      held.fov[word] = data;
    } else {
      held.span[word] = data;
    }
    bench.shadow_bank = held;
    bench.write_shadow_bank(next);
    compare_tables(clocked, regs::kShadowBank, next, "shadow", k + 1);
    compare_tables(clocked, regs::kActiveBank, banks[k + 1], "active", k + 1);
  }
  if (!next_cycle_hits[0] || !next_cycle_hits[1]) {
    fail("FOV " + std::to_string(next_cycle_hits[1]) + " and SPAN " +
         std::to_string(next_cycle_hits[0]) +
         " writes landed in the access cycle right after switch done");
  }

  CheckOptions options;
  bench.drain();
  bench.check(options);
  for (const auto& sw : bench.model->switches()) {
    if (!sw.fired) fail("a switch never fired in the model, so the stimulus is too short");
  }

  std::map<fc::Reject, size_t> rejects;
  for (const auto& event : bench.model->events()) rejects[event.reject]++;
  if (!rejects[fc::Reject::kFov] || !rejects[fc::Reject::kSpan]) {
    fail("the FOV and span tables rejected no event");
  }
  return bench.summary + " switches=" + std::to_string(kSwitches) +
         " next-cycle FOV/SPAN writes=" + std::to_string(next_cycle_hits[1]) + "/" +
         std::to_string(next_cycle_hits[0]) + " refused=" +
         std::to_string(refused) + " zero-wait-reads=" + std::to_string(clocked.reads);
}

// Pile-up reject and the histogram enables change at T, each epoch taking its own
std::string test_bank_unit_enables(const TestArgs& args) {
  int links = args.links ? args.links : 32;
  uint32_t mask = even_mask(links);
  Bench bench(args.seed, links);
  bench.start();

  fc::Bank base;
  base.tof_bins = 16;
  base.tof_half = 200;
  base.tof_recip = 65536 / 25;
  base.radial = 256;
  base.hist_prompt_base = kPromptBase;
  base.hist_delayed_base = kDelayedBase;
  base.stride_radial = 16;
  base.stride_view = 256 * 16;
  base.stride_plane = 256 * 256 * 16;

  // epochs: both histograms without reject, prompts only with reject, delayeds only without
  std::vector<fc::Bank> banks(3, base);
  banks[0].control = 0xF00;
  banks[1].control = 0x700 | regs::kControlPileupReject;
  banks[2].control = 0xB00;

  auto singles = bench.generator.generate(banks_scan(120, 16, mask, 0.08), 0);
  start_scan(bench, banks[0], singles, mask);
  bench.write_shadow_bank(banks[1]);
  bench.run(lsb_to_cycles(2 * kUs));

  for (unsigned k = 0; k < 2; k++) {
    arm_gate(bench, 21 + k);
    wait_done(bench, k + 1);
    if (k == 0) {
      bench.shadow_bank = banks[1];
      bench.write_shadow_bank(banks[2]);
      bench.run(lsb_to_cycles(3 * kUs));
    }
  }

  CheckOptions options;
  options.latency_target = false;
  bench.drain();
  bench.check(options);
  for (const auto& sw : bench.model->switches()) {
    if (!sw.fired) fail("a switch never fired in the model, so the stimulus is too short");
  }

  // each epoch must show the settings it was given
  std::vector<size_t> pileup(3, 0);
  for (const auto& single : bench.model->singles()) {
    if (single.fate == fc::Fate::kPileup && single.epoch < 3) pileup[single.epoch]++;
  }
  std::vector<std::map<bool, size_t>> histogrammed(3);
  for (const auto& event : bench.model->events()) {
    if (event.epoch < 3 && event.reject == fc::Reject::kNone && event.to_hist) {
      histogrammed[event.epoch][event.delayed]++;
    }
  }
  if (pileup[0] || !pileup[1] || pileup[2]) fail("pile-up reject did not follow its epoch");
  if (!histogrammed[0][false] || !histogrammed[0][true] || !histogrammed[1][false] ||
      histogrammed[1][true] || histogrammed[2][false] || !histogrammed[2][true]) {
    fail("histogram enables did not follow their epoch");
  }
  return bench.summary + " pile-up drops per epoch " + std::to_string(pileup[0]) + "/" +
         std::to_string(pileup[1]) + "/" + std::to_string(pileup[2]);
}

}  // namespace

void add_banks_tests(std::map<std::string, TestBody>& registry) {
  registry["bank_table_copy"] = test_bank_table_copy;
  registry["bank_unit_enables"] = test_bank_unit_enables;
}
