#include <cstdio>
#include <random>

#include "bench.h"
#include "tests.h"

namespace {

void expect_read(Bench& bench, uint16_t addr, uint32_t value, const char* name) {
  uint32_t seen = bench.read(addr);
  if (seen != value) {
    char text[96];
    std::snprintf(text, sizeof text, "%s reads 0x%x, expected 0x%x", name, seen, value);
    fail(text);
  }
}

void expect_unmapped(Bench& bench, uint16_t addr) {
  if (!bench.apb.transfer(false, addr, 0).error)
    fail("read of unmapped 0x" + std::to_string(addr) + " not refused");
}

std::string test_reset_access(const TestArgs& args) {
  Bench bench(args.seed);
  bench.reset();
  uint64_t release = bench.h.release_cycle;

  // an access set up while the internal reset holds waits for the second cycle after release
  ApbResult id = bench.apb.transfer(false, FC_DIG_ID, 0);
  if (id.error || id.data != FC_DIG_ID_VALUE) fail("ID wrong in the first access after reset");
  if (id.cycle != release + 3)
    fail("held access completed " + std::to_string(id.cycle - release) + " cycles after rst_ni rose");

  // an access set up in the first cycle after release completes in the next one
  bench.reset();
  release = bench.h.release_cycle;
  bench.h.steps(2);
  ApbResult early = bench.apb.transfer(false, FC_DIG_ID, 0);
  if (early.error || early.data != FC_DIG_ID_VALUE || early.cycle != release + 3)
    fail("access set up in the first cycle after release did not complete in the next");

  // reset values
  expect_read(bench, FC_DIG_BUILD, kChannels, "BUILD");
  expect_read(bench, FC_DIG_CONTROL, 0, "CONTROL");
  expect_read(bench, FC_DIG_CFD, FC_DIG_CFD_RESET, "CFD");
  expect_read(bench, FC_DIG_PULSE, FC_DIG_PULSE_RESET, "PULSE");
  expect_read(bench, FC_DIG_HYSTERESIS, FC_DIG_HYSTERESIS_RESET, "HYSTERESIS");
  expect_read(bench, FC_DIG_PILEUP, FC_DIG_PILEUP_RESET, "PILEUP");
  expect_read(bench, FC_DIG_ENERGY, FC_DIG_ENERGY_RESET, "ENERGY");
  expect_read(bench, FC_DIG_SHAPE, FC_DIG_SHAPE_RESET, "SHAPE");
  expect_read(bench, FC_DIG_HEARTBEAT, FC_DIG_HEARTBEAT_RESET, "HEARTBEAT");
  expect_read(bench, FC_DIG_CASCADE_SKEW, FC_DIG_CASCADE_SKEW_RESET, "CASCADE_SKEW");
  expect_read(bench, FC_DIG_TIME_OFFSET, 0, "TIME_OFFSET");
  expect_read(bench, FC_DIG_IRQ_RAW, 0, "IRQ_RAW");
  expect_read(bench, FC_DIG_STATUS, 0, "STATUS");
  expect_read(bench, FC_DIG_SNAPSHOT, 0, "SNAPSHOT");
  for (int n = 0; n < kChannels; n += 7) {
    expect_read(bench, FC_DIG_THRESHOLD(n), FC_DIG_THRESHOLD_RESET, "THRESHOLD");
    expect_read(bench, FC_DIG_BASELINE(n), 0, "BASELINE");
    expect_read(bench, FC_DIG_CHANNEL(n), static_cast<uint32_t>(n) << 16, "CHANNEL");
  }
  for (int f = 0; f < 256; f += 17) expect_read(bench, FC_DIG_FINE(f), f, "FINE");

  // module time is zero in the first cycle after release and counts from there
  ApbResult now = bench.apb.transfer(false, FC_DIG_TIME_NOW_LO, 0);
  uint64_t want = (now.cycle - (release + 2)) * 256;
  if (now.data != static_cast<uint32_t>(want))
    fail("TIME_NOW_LO reads " + std::to_string(now.data) + ", expected " + std::to_string(want));
  expect_read(bench, FC_DIG_TIME_NOW_HI, 0, "TIME_NOW_HI");

  // refused accesses
  expect_unmapped(bench, 0x0100);
  expect_unmapped(bench, FC_DIG_CHAN_COUNT(0, 7));
  if (kChannels < 64) {
    expect_unmapped(bench, FC_DIG_THRESHOLD(kChannels));
    expect_unmapped(bench, FC_DIG_CHAN_COUNT(kChannels, 0));
  }
  bench.write_refused(FC_DIG_ID, 0);
  bench.write_refused(FC_DIG_BUILD, 0);

  // strobes, and a strobed write checked on the value it would leave
  if (bench.apb.transfer(true, FC_DIG_HYSTERESIS, 0xABC, 0x2).error) fail("strobed write refused");
  expect_read(bench, FC_DIG_HYSTERESIS, 0xA10, "strobed HYSTERESIS");
  bench.apb.write(FC_DIG_HYSTERESIS, FC_DIG_HYSTERESIS_RESET);
  if (!bench.apb.transfer(true, FC_DIG_PULSE, 0, 0x4).error)
    fail("PULSE write leaving INSPECT below GATE was not refused");
  expect_read(bench, FC_DIG_PULSE, FC_DIG_PULSE_RESET, "PULSE after a refused strobed write");

  // shape and re-arm fields
  bench.apb.write(FC_DIG_SHAPE, 0xFFFFFFFFu);
  expect_read(bench, FC_DIG_SHAPE, FC_DIG_SHAPE_RATIO_MASK | FC_DIG_SHAPE_MARGIN_MASK, "SHAPE");
  bench.apb.write(FC_DIG_SHAPE, FC_DIG_SHAPE_RESET);
  bench.apb.write(FC_DIG_HYSTERESIS, 0xFFFFFFFFu);
  expect_read(bench, FC_DIG_HYSTERESIS, FC_DIG_HYSTERESIS_MASK | FC_DIG_HYSTERESIS_REARM_HOLD_MASK, "HYSTERESIS");
  bench.apb.write(FC_DIG_HYSTERESIS, FC_DIG_HYSTERESIS_RESET);

  // traffic, then a reset in the middle of it
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  bench.start(settings, kChannels < 8 ? kChannels : 8);
  bench.h.sink.set_random(0.7);
  bench.h.cascade.start(bench.now_time() + bench.h.cascade.offset);
  bench.random_pulses(rng, 8, 60, bench.h.cycle + 50, 20);
  bench.run(700);
  bench.h.assert_reset();
  bench.h.steps(3);
  bench.reset(5);
  release = bench.h.release_cycle;

  // an upstream beat waiting at the release is taken in the first cycle after it, and discarded
  size_t taken = bench.h.cascade.log.size();
  bench.h.cascade.start(0);
  bench.h.steps(2);
  ApbResult first = bench.write(FC_DIG_HYSTERESIS, 20);
  if (first.cycle != release + 3) fail("first write after a reset in traffic was late");
  if (bench.h.cascade.log.size() <= taken || bench.h.cascade.log[taken].cycle != release + 2)
    fail("cascade beat not taken in the first cycle after release");
  bench.h.cascade.stop();
  expect_read(bench, FC_DIG_HYSTERESIS, 20, "HYSTERESIS");
  expect_read(bench, FC_DIG_CONTROL, 0, "CONTROL after reset");

  // a clean run after the reset
  bench.h.sink.set_random(0.8);
  bench.pulses.clear();
  settings.hysteresis = 20;
  bench.start(settings, kChannels < 8 ? kChannels : 8);
  bench.random_pulses(rng, 8, 40, bench.h.cycle + 50, 25);
  bench.run(1100);
  return bench.finish();
}

std::string test_smoke(const TestArgs& args) {
  Bench bench(args.seed);
  std::mt19937_64 rng(args.seed);
  dig::Settings settings;
  bench.start(settings, 8);
  bench.random_pulses(rng, 8, 40, bench.h.cycle + 60, 30);
  bench.run(40 * 30 + 100);
  return bench.finish();
}

TestRegistration reset_access("reset_access", test_reset_access);
TestRegistration smoke("smoke", test_smoke);

}  // namespace
