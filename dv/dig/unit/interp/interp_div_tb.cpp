#include "Vfc_dig_interp_div.h"
#include "verilated.h"

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>

namespace {

constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;

struct Record {
  int64_t before;
  int64_t after;
  uint64_t time;
  uint32_t payload;
};

struct Phase {
  const char* name;
  double valid_rate;
  double ready_rate;
  int records;
};

int64_t pick(std::mt19937_64& rng, int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(rng);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int cfd_width = 20;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+cfdw=", 0) == 0) cfd_width = std::stoi(arg.substr(6));
  }
  std::mt19937_64 rng(seed);
  const int64_t top = (int64_t{1} << (cfd_width - 1)) - 1;
  const int64_t bottom = -(int64_t{1} << (cfd_width - 1));

  Vfc_dig_interp_div dut;
  dut.clk_i = 0;
  dut.rst_ni = 0;
  dut.valid_i = 0;
  dut.ready_i = 0;
  dut.eval();

  auto tick = [&]() {
    dut.clk_i = 1;
    dut.eval();
    dut.clk_i = 0;
    dut.eval();
  };
  for (int i = 0; i < 4; i++) tick();
  dut.rst_ni = 1;
  dut.eval();

  // operands: corners first, then random spans of every size
  auto make = [&](uint64_t index) {
    Record record{};
    switch (index) {
      case 0: record.before = 0; record.after = 1; break;
      case 1: record.before = bottom; record.after = top; break;
      case 2: record.before = bottom; record.after = 1; break;
      case 3: record.before = -1; record.after = 1; break;
      case 4: record.before = 0; record.after = top; break;
      case 5: record.before = -top; record.after = 1; break;
      default: {
        int bits = static_cast<int>(pick(rng, 1, cfd_width - 1));
        int64_t span = (int64_t{1} << bits) - 1;
        record.before = -pick(rng, 0, span);
        record.after = pick(rng, 1, std::min(span, top));
        if (pick(rng, 0, 7) == 0) record.before = bottom;
        break;
      }
    }
    return record;
  };

  const Phase phases[] = {
      {"streaming", 1.0, 1.0, 4000},
      {"sparse", 0.3, 1.0, 2000},
      {"back-pressure", 1.0, 0.4, 4000},
      {"mixed", 0.7, 0.7, 6000},
  };

  std::deque<Record> expected;
  uint64_t sent = 0;
  uint64_t received = 0;
  uint64_t errors = 0;
  uint64_t clock = 1000;
  uint64_t floor_time = clock;
  uint64_t cycles_full_rate = 0;
  uint64_t received_full_rate = 0;
  Record pending{};
  bool holding = false;
  std::uniform_real_distribution<double> unit(0.0, 1.0);

  for (const Phase& phase : phases) {
    uint64_t target = sent + phase.records;
    uint64_t idle = 0;
    while ((sent < target || !expected.empty()) && idle < 1000) {
      // drive inputs before the edge
      if (!holding && sent < target && unit(rng) < phase.valid_rate) {
        pending = make(sent);
        pending.time = (floor_time + pick(rng, 0, 4000)) & kTimeMask;
        pending.payload = static_cast<uint32_t>(rng());
        holding = true;
      }
      dut.valid_i = holding;
      dut.before_i = static_cast<uint32_t>(pending.before) & ((1u << cfd_width) - 1);
      dut.after_i = static_cast<uint32_t>(pending.after);
      dut.time_i = pending.time;
      dut.payload_i = pending.payload;
      dut.wmark_i = (uint64_t{1} << 48) | (floor_time & kTimeMask);
      dut.ready_i = unit(rng) < phase.ready_rate;
      dut.eval();

      if (dut.valid_o && dut.ready_i) {
        if (expected.empty()) {
          std::printf("FAIL: output with nothing expected\n");
          return 1;
        }
        Record want = expected.front();
        expected.pop_front();
        uint64_t numerator = static_cast<uint64_t>(-want.before);
        uint64_t divisor = static_cast<uint64_t>(want.after - want.before);
        uint32_t fraction = static_cast<uint32_t>(numerator * 256 / divisor);
        if (dut.fraction_o != fraction || dut.time_o != want.time ||
            dut.payload_o != want.payload) {
          if (errors++ < 10)
            std::printf("FAIL record %llu: c %lld %lld fraction %u want %u\n",
                        static_cast<unsigned long long>(received),
                        static_cast<long long>(want.before), static_cast<long long>(want.after),
                        dut.fraction_o, fraction);
        }
        received++;
        if (phase.valid_rate == 1.0 && phase.ready_rate == 1.0) received_full_rate++;
        idle = 0;
      } else {
        idle++;
      }
      if (dut.valid_i && dut.ready_o) {
        expected.push_back(pending);
        holding = false;
        sent++;
      }
      if (phase.valid_rate == 1.0 && phase.ready_rate == 1.0) cycles_full_rate++;

      tick();
      clock += 256;
      // the watermark bounds the record waiting at the input as well
      uint64_t raised = floor_time + 256;
      if (unit(rng) < 0.1 && (!holding || raised <= pending.time)) floor_time = raised;
    }
    if (!expected.empty()) {
      std::printf("FAIL: %zu records stuck after phase %s\n", expected.size(), phase.name);
      return 1;
    }
  }

  double rate = static_cast<double>(received_full_rate) / static_cast<double>(cycles_full_rate);
  std::printf("interp divider: %llu records, %llu mismatches, full-rate throughput %.3f\n",
              static_cast<unsigned long long>(received), static_cast<unsigned long long>(errors),
              rate);
  if (errors != 0 || received != sent || rate < 0.99) {
    std::printf("FAIL\n");
    return 1;
  }
  return 0;
}
