#include "Vtb_interp.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

namespace {

constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr int kCfdWidth = 18;
constexpr int kEnergySumWidth = 19;
constexpr int kFineMin = -512;
constexpr uint64_t kLatencyLimit = 12;

struct Record {
  int channel;
  uint64_t time;
  int64_t before;
  int64_t after;
  int64_t energy_sum;
  int energy_shift;
  int pileup;
  uint64_t accepted;
};

struct FineWrite {
  uint64_t cycle;
  int index;
  int value;
};

uint64_t mask_bits(int64_t value, int width) {
  return static_cast<uint64_t>(value) & ((uint64_t{1} << width) - 1);
}

// a before b modulo 2^48
bool before(uint64_t a, uint64_t b) { return ((a - b) & kTimeMask) >> 47; }

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int channels = 64;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+channels=", 0) == 0) channels = std::stoi(arg.substr(10));
  }
  std::mt19937_64 rng(seed);
  auto pick = [&](int64_t low, int64_t high) {
    return std::uniform_int_distribution<int64_t>(low, high)(rng);
  };
  std::uniform_real_distribution<double> unit(0.0, 1.0);

  Vtb_interp dut;
  uint64_t cycle = 0;
  auto tick = [&]() {
    dut.clk_i = 1;
    dut.eval();
    dut.clk_i = 0;
    dut.eval();
    cycle++;
  };

  dut.clk_i = 0;
  dut.rst_ni = 0;
  dut.in_valid_i = 0;
  dut.out_ready_i = 1;
  dut.fine_write_i = 0;
  dut.eval();
  for (int i = 0; i < 3; i++) tick();
  dut.rst_ni = 1;

  // crystal map, one entry per cycle
  std::vector<int> crystal(channels);
  for (int channel = 0; channel < channels; channel++) {
    crystal[channel] = static_cast<int>(pick(0, 1023));
    dut.map_channel_i = channel;
    dut.map_crystal_i = crystal[channel];
    tick();
  }
  dut.map_channel_i = 0;
  dut.map_crystal_i = crystal[0];

  std::vector<int> table(256);
  for (int f = 0; f < 256; f++) table[f] = f;
  std::vector<FineWrite> writes;
  auto table_at = [&](int index, uint64_t lookup_cycle) {
    int value = index;
    for (const FineWrite& write : writes)
      if (write.index == index && write.cycle < lookup_cycle) value = write.value;
    return value;
  };

  uint64_t errors = 0;
  uint64_t checked = 0;
  uint64_t worst_latency = 0;
  uint64_t wmark_latency = 0;
  auto fail = [&](const char* what, uint64_t got, uint64_t want) {
    if (errors++ < 10)
      std::printf("FAIL cycle %llu %s: got %llx want %llx\n", static_cast<unsigned long long>(cycle),
                  what, static_cast<unsigned long long>(got), static_cast<unsigned long long>(want));
  };

  // the identity table reads back after reset
  for (int f = 0; f < 256; f += 17) {
    dut.fine_index_i = f;
    dut.eval();
    if (dut.fine_read_o != static_cast<uint32_t>(f)) fail("reset table", dut.fine_read_o, f);
  }

  struct Phase {
    const char* name;
    double valid_rate;
    double ready_rate;
    double write_rate;
    int records;
  };
  const Phase phases[] = {
      {"streaming", 1.0, 1.0, 0.0, 3000},
      {"table writes", 1.0, 1.0, 0.2, 3000},
      {"back-pressure", 0.8, 0.5, 0.1, 3000},
      {"sparse", 0.2, 0.9, 0.05, 1500},
  };

  uint64_t floor_time = 1 << 20;
  int64_t offset = 0;
  std::deque<Record> flight;
  uint64_t wmark_seen = 0;
  bool wmark_any = false;
  uint64_t out_first = 0;
  bool out_shown = false;

  for (const Phase& phase : phases) {
    // a new offset with the pipeline empty, then the watermark latency
    offset = pick(-100000, 100000);
    dut.time_offset_i = static_cast<uint32_t>(offset);
    floor_time += 4096;
    dut.in_wmark_valid_i = 1;
    dut.in_wmark_i = floor_time;
    uint64_t want_wmark = (floor_time + offset + kFineMin) & kTimeMask;
    uint64_t start = cycle;
    for (int i = 0; i < 20 && !(dut.out_wmark_valid_o && dut.out_wmark_o == want_wmark); i++) {
      tick();
      dut.eval();
    }
    if (dut.out_wmark_o != want_wmark) fail("idle watermark", dut.out_wmark_o, want_wmark);
    wmark_latency = std::max(wmark_latency, cycle - start);
    wmark_seen = want_wmark;
    wmark_any = true;

    Record pending{};
    bool holding = false;
    int sent = 0;
    int idle = 0;
    while ((sent < phase.records || !flight.empty() || holding) && idle < 200) {
      if (!holding && sent < phase.records && unit(rng) < phase.valid_rate) {
        pending.channel = static_cast<int>(pick(0, channels - 1));
        pending.time = (floor_time + 256 * pick(0, 40)) & kTimeMask;
        int bits = static_cast<int>(pick(1, kCfdWidth - 1));
        int64_t span = (int64_t{1} << bits) - 1;
        pending.before = -pick(0, span);
        pending.after = pick(1, std::min<int64_t>(span, (1 << (kCfdWidth - 1)) - 1));
        pending.energy_sum = pick(-(1 << 12), (1 << (kEnergySumWidth - 1)) - 1);
        pending.energy_shift = static_cast<int>(pick(0, 15));
        pending.pileup = static_cast<int>(pick(0, 1));
        holding = true;
        sent++;
      }
      dut.in_valid_i = holding;
      dut.in_channel_i = pending.channel;
      dut.in_time_i = pending.time;
      dut.in_before_i = static_cast<uint32_t>(mask_bits(pending.before, kCfdWidth));
      dut.in_after_i = static_cast<uint32_t>(mask_bits(pending.after, kCfdWidth));
      dut.in_energy_sum_i = static_cast<uint32_t>(mask_bits(pending.energy_sum, kEnergySumWidth));
      dut.in_energy_shift_i = pending.energy_shift;
      dut.in_pileup_i = pending.pileup;
      dut.in_wmark_i = floor_time;
      dut.out_ready_i = unit(rng) < phase.ready_rate;
      dut.fine_write_i = unit(rng) < phase.write_rate;
      int write_index = static_cast<int>(pick(0, 255));
      int write_value = static_cast<int>(pick(-512, 511));
      dut.fine_index_i = write_index;
      dut.fine_value_i = static_cast<uint32_t>(mask_bits(write_value, 10));
      dut.eval();

      // watermark never above a later single
      if (dut.out_wmark_valid_o) {
        if (!wmark_any || before(wmark_seen, dut.out_wmark_o)) wmark_seen = dut.out_wmark_o;
        wmark_any = true;
      }
      if (dut.out_valid_o) {
        if (!out_shown) {
          out_first = cycle;
          out_shown = true;
        }
        if (dut.out_ready_i) {
          Record want = flight.front();
          flight.pop_front();
          uint64_t numerator = static_cast<uint64_t>(-want.before);
          uint64_t divisor = static_cast<uint64_t>(want.after - want.before);
          int fraction = static_cast<int>(numerator * 256 / divisor);
          // the table is read in the cycle before the single first shows
          int fine = table_at(fraction, out_first - 1);
          uint64_t time = (want.time + static_cast<uint64_t>(offset) + static_cast<uint64_t>(fine)) &
                          kTimeMask;
          int64_t clamped = std::max<int64_t>(want.energy_sum, 0) >> want.energy_shift;
          uint32_t energy = static_cast<uint32_t>(std::min<int64_t>(clamped, 4095));
          if (dut.out_time_o != time) fail("time", dut.out_time_o, time);
          if (dut.out_local_o != static_cast<uint32_t>(crystal[want.channel]))
            fail("local index", dut.out_local_o, crystal[want.channel]);
          if (dut.out_energy_o != energy) fail("energy", dut.out_energy_o, energy);
          if (dut.out_pileup_o != static_cast<uint32_t>(want.pileup))
            fail("pileup", dut.out_pileup_o, want.pileup);
          if (dut.out_reserved_o != 0) fail("reserved", dut.out_reserved_o, 0);
          if (wmark_any && before(dut.out_time_o, wmark_seen))
            fail("single below an earlier watermark", dut.out_time_o, wmark_seen);
          if (phase.ready_rate == 1.0)
            worst_latency = std::max(worst_latency, out_first - want.accepted);
          checked++;
          out_shown = false;
        }
        idle = 0;
      } else {
        idle++;
      }
      if (dut.in_valid_i && dut.in_ready_o) {
        pending.accepted = cycle;
        flight.push_back(pending);
        holding = false;
      }
      if (dut.fine_write_i) {
        writes.push_back({cycle, write_index, write_value});
        table[write_index] = write_value;
      }
      tick();
      // the input watermark bounds the record waiting at the input too
      uint64_t raised = floor_time + 256;
      if (unit(rng) < 0.3 && (!holding || raised <= pending.time)) floor_time = raised;
    }
    if (!flight.empty() || holding) {
      std::printf("FAIL: records stuck in phase %s\n", phase.name);
      return 1;
    }
  }

  // table read back
  dut.fine_write_i = 0;
  for (int f = 0; f < 256; f++) {
    dut.fine_index_i = f;
    dut.eval();
    if (dut.fine_read_o != mask_bits(table[f], 10)) fail("table read", dut.fine_read_o, table[f]);
  }

  std::printf(
      "interp: channels %d, %llu singles checked, %llu mismatches, record latency %llu, watermark "
      "latency %llu (limit %llu)\n",
      channels, static_cast<unsigned long long>(checked), static_cast<unsigned long long>(errors),
      static_cast<unsigned long long>(worst_latency), static_cast<unsigned long long>(wmark_latency),
      static_cast<unsigned long long>(kLatencyLimit));
#if VM_COVERAGE
  if (const char* folder = std::getenv("FC_COVERAGE_DIR")) {
    const std::string name = std::string(folder) + "/interp_ch" + std::to_string(channels) + "_" +
                             std::to_string(seed) + ".dat";
    Verilated::threadContextp()->coveragep()->write(name.c_str());
  }
#endif
  if (errors != 0 || worst_latency > kLatencyLimit || wmark_latency > kLatencyLimit) {
    std::printf("FAIL\n");
    return 1;
  }
  return 0;
}
