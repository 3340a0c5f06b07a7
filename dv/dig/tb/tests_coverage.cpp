#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "tests.h"

namespace {

void expect(bool condition, const std::string& what) {
  if (!condition) fail(what);
}

// every counter of a later copy is at least the one of an earlier copy
void expect_not_below(const Snapshot& later, const Snapshot& earlier, const std::string& what) {
  for (int i = 0; i < dig::kGlobalCounts; i++) {
    if (later.global[i] < earlier.global[i])
      fail(what + ": global counter " + std::to_string(i) + " went down");
  }
  for (int n = 0; n < kChannels; n++) {
    for (int j = 0; j < dig::kChannelCounts; j++) {
      if (later.channel[n][j] < earlier.channel[n][j])
        fail(what + ": channel " + std::to_string(n) + " counter " + std::to_string(j) +
             " went down");
    }
  }
}

// Snapshots are started while pulses are being counted, so that an event can reach a channel's
// counters in the cycle of its visit by the snapshot copy. Interrupt clears meet a cascade drop in
// every cycle, and unmapped holes of the register space are read.
std::string test_csr_traffic(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  const int channels = kChannels < 8 ? kChannels : 8;
  bench.start(settings, channels, Bench::kStartTime, true);
  bench.write(FC_DIG_IRQ_ENABLE, FC_DIG_IRQ_CASCADE_DROP);
  CascadeDriver& cascade = bench.h.cascade;
  cascade.start(static_cast<int64_t>(bench.now_time()) + cascade.offset);
  bench.h.sink.set_random(0.9);

  // unmapped holes
  for (uint16_t addr : {uint16_t{0x0C00}, uint16_t{0x0FFC}, uint16_t{0x0100}}) {
    if (!bench.apb.transfer(false, addr, 0).error)
      fail("read of unmapped 0x" + std::to_string(addr) + " not refused");
  }

  // snapshots in traffic
  std::vector<Snapshot> copies;
  for (int round = 0; round < 100; round++) {
    bench.random_pulses(rng, channels, 60, bench.h.cycle + 10, 4);
    bench.run(10 + rng() % 30);
    bench.write(FC_DIG_SNAPSHOT, FC_DIG_SNAPSHOT_START);

    // the copy visits every channel once, so these accesses fall inside it
    bench.write_refused(FC_DIG_SNAPSHOT, FC_DIG_SNAPSHOT_START);
    const int channel = static_cast<int>(rng() % channels);
    if (!bench.apb.transfer(false, FC_DIG_CHAN_COUNT(channel, 0), 0).error)
      fail("CHAN_COUNT read while SNAPSHOT is busy was not refused");

    int polls = 0;
    while (bench.read(FC_DIG_SNAPSHOT) & FC_DIG_SNAPSHOT_BUSY) {
      if (++polls > kChannels + 8) fail("SNAPSHOT stays busy");
    }
    Snapshot copy;
    for (int i = 0; i < dig::kGlobalCounts; i++) copy.global[i] = bench.read(FC_DIG_COUNT(i));
    copy.channel.resize(kChannels);
    for (int n = 0; n < kChannels; n++) {
      for (int j = 0; j < dig::kChannelCounts; j++)
        copy.channel[n][j] = bench.read(FC_DIG_CHAN_COUNT(n, j));
    }
    if (!copies.empty()) expect_not_below(copy, copies.back(), "snapshot " + std::to_string(round));
    copies.push_back(copy);
  }

  // Clears of the cascade drop bit while reserved beats are dropped in every cycle. The local
  // singles have left first, because the burst holds back the upstream watermark.
  bench.settle();
  for (int beat = 0; beat < 400; beat++) cascade.inject((uint64_t{2} << 62) | 0x55);
  bench.run(20);
  for (int clear = 0; clear < 8; clear++) {
    bench.write(FC_DIG_IRQ_STATUS, FC_DIG_IRQ_CASCADE_DROP);
    expect(bench.read(FC_DIG_IRQ_RAW) & FC_DIG_IRQ_CASCADE_DROP,
           "cascade drop bit cleared while drops went on");
    bench.run(5 + rng() % 10);
  }
  expect(cascade.pending() > 0, "reserved beats ran out before the last clear");

  std::string summary = bench.finish();
  for (const Snapshot& copy : copies) expect_not_below(bench.counts, copy, "final snapshot");
  expect(bench.counts.global[dig::kDropReserved] == 400, "not every reserved beat was dropped");
  return summary;
}

TestRegistration csr_traffic("csr_traffic", test_csr_traffic);

}  // namespace
